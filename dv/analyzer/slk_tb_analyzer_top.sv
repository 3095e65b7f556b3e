// Multiplicity analyzer testbench

module slk_tb_analyzer_top;

  localparam logic [15:0] WINDOW_LOW = 16'h1000;
  localparam logic [15:0] WINDOW_HIGH = 16'h2000;
  localparam int unsigned WINDOW_ACCESS_CLOCKS = 6;
  localparam int unsigned PROGRESS_CLOCKS = 100000;
  localparam int unsigned ERROR_LIMIT = 100;

  // Clock, 2 ns
  logic                    clk;

  // Design ports
  logic                    rst_n;
  logic                    s_axis_tvalid;
  logic                    s_axis_tready;
  logic            [127:0] s_axis_tdata;
  logic                    s_axis_tlast;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic            [ 15:0] paddr;
  logic            [ 31:0] pwdata;
  logic            [  3:0] pstrb;
  logic            [  2:0] pprot;
  logic            [ 31:0] prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    irq;

  // Sequencer requests
  logic            [ 63:0] clock_index;
  logic            [ 63:0] clock_total;
  logic                    apb_start;
  logic                    apb_write;
  logic                    apb_expect_error;
  logic                    apb_check_status;
  logic                    apb_check_data;
  logic            [ 15:0] apb_addr;
  logic            [ 31:0] apb_wdata;
  logic            [  3:0] apb_strb;
  logic            [ 31:0] apb_expected;
  logic            [ 31:0] apb_mask;
  logic            [ 31:0] apb_line;
  logic                    sync_start;
  logic            [  7:0] ready_percent;
  logic                    ended;

  // Results of the models
  logic                    source_idle;
  logic                    apb_idle;
  int                      sequencer_errors;
  int                      source_errors;
  int                      beat_file_errors;
  int                      apb_errors;
  int                      beat_errors;
  int                      irq_errors;
  int                      offered_beats;
  int                      logged_beats;
  int                      irq_changes;
  int                      read_count;
  int                      write_count;
  int                      register_accesses;
  int                      window_accesses;
  int                      worst_register_waits;
  int                      worst_window_waits;
  logic                    stopping;
  longint unsigned         max_clocks;
  int unsigned             progress_clocks;
  bit                      verdict_given = 1'b0;

  initial clk = 1'b0;
  always #1 clk = !clk;

  slk_analyzer_top `ifdef SLK_TB_BIN_WIDTH #(.BIN_WIDTH(`SLK_TB_BIN_WIDTH)) `endif u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  slk_tb_sequencer #(
      .LONG_ACCESS_LOW(32'(WINDOW_LOW)),
      .LONG_ACCESS_HIGH(32'(WINDOW_HIGH)),
      .LONG_ACCESS_CLOCKS(WINDOW_ACCESS_CLOCKS)
  ) u_sequencer (
      .clk(clk),
      .rst_n(rst_n),
      .clock_index(clock_index),
      .clock_total(clock_total),
      .apb_start(apb_start),
      .apb_write(apb_write),
      .apb_expect_error(apb_expect_error),
      .apb_check_status(apb_check_status),
      .apb_check_data(apb_check_data),
      .apb_addr(apb_addr),
      .apb_wdata(apb_wdata),
      .apb_strb(apb_strb),
      .apb_expected(apb_expected),
      .apb_mask(apb_mask),
      .apb_line(apb_line),
      .sync_start(sync_start),
      .ready_percent(ready_percent),
      .ended(ended),
      .error_count(sequencer_errors)
  );

  slk_tb_analyzer_apb_master #(
      .WINDOW_LOW (WINDOW_LOW),
      .WINDOW_HIGH(WINDOW_HIGH)
  ) u_apb_master (
      .clk(clk),
      .rst_n(rst_n),
      .clock_index(clock_index),
      .start(apb_start),
      .request_write(apb_write),
      .request_expect_error(apb_expect_error),
      .request_check_status(apb_check_status),
      .request_check_data(apb_check_data),
      .request_addr(apb_addr),
      .request_wdata(apb_wdata),
      .request_strb(apb_strb),
      .request_expected(apb_expected),
      .request_mask(apb_mask),
      .request_line(apb_line),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .idle(apb_idle),
      .read_count(read_count),
      .write_count(write_count),
      .register_accesses(register_accesses),
      .window_accesses(window_accesses),
      .worst_register_waits(worst_register_waits),
      .worst_window_waits(worst_window_waits),
      .error_count(apb_errors)
  );

  slk_tb_axis_source u_axis_source (
      .clk(clk),
      .rst_n(rst_n),
      .clock_index(clock_index),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .tdata(s_axis_tdata),
      .tlast(s_axis_tlast),
      .idle(source_idle),
      .beat_count(offered_beats),
      .file_errors(beat_file_errors),
      .error_count(source_errors)
  );

  slk_tb_beat_logger u_beat_logger (
      .clk(clk),
      .rst_n(rst_n),
      .clock_index(clock_index),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .tdata(s_axis_tdata),
      .tlast(s_axis_tlast),
      .beat_count(logged_beats),
      .error_count(beat_errors)
  );

  slk_tb_irq_logger u_irq_logger (
      .clk(clk),
      .rst_n(rst_n),
      .clock_index(clock_index),
      .irq(irq),
      .change_count(irq_changes),
      .error_count(irq_errors)
  );

  function automatic int total_errors();
    return sequencer_errors + beat_file_errors + source_errors + apb_errors + beat_errors +
        irq_errors;
  endfunction

  // Close the logs and give the verdict
  task automatic finish_run(input string reason);
    int unreached;
    verdict_given = 1'b1;
    u_apb_master.close_log();
    u_beat_logger.close_log();
    u_irq_logger.close_log();
    unreached = reason.len() == 0 ? u_axis_source.unreached_beats() : 0;
    $display("[tb] %0d clocks, %0d beats, %0d irq changes, %0d reads, %0d writes", clock_total,
             logged_beats, irq_changes, read_count, write_count);
    $display("[tb] wait states: %0d register accesses, worst %0d; %0d window accesses, worst %0d",
             register_accesses, worst_register_waits, window_accesses, worst_window_waits);
    if (unreached != 0)
      $display("ERROR %0d beats lie in reset segments the run never reached", unreached);
    if (reason.len() != 0 || total_errors() != 0 || unreached != 0) begin
      if (reason.len() != 0)
        $display("FAIL slk_tb_analyzer_top: %0d errors, %s", total_errors(), reason);
      else $display("FAIL slk_tb_analyzer_top: %0d errors", total_errors());
      $fatal(1, "testbench failed");
    end
    $display("PASS slk_tb_analyzer_top");
    $finish;
  endtask

  initial begin
    stopping = 1'b0;
    if (!$value$plusargs("max_clocks=%d", max_clocks)) max_clocks = 2_000_000;
    if (!$value$plusargs("progress=%d", progress_clocks)) progress_clocks = PROGRESS_CLOCKS;
    $display("[tb] cycle limit %0d", max_clocks);
  end

  // Progress, watchdog and the end of the run
  always @(posedge clk) begin
    if (progress_clocks != 0 && clock_total != 0 && clock_total % 64'(progress_clocks) == 0) begin
      $display("[tb] clock %0d: t=%0d, %0d beats, %0d reads, %0d writes", clock_total, clock_index,
               logged_beats, read_count, write_count);
    end
    if (clock_total >= max_clocks) finish_run("cycle limit reached");
    if (total_errors() >= ERROR_LIMIT) finish_run("error limit reached");
    if (sequencer_errors + beat_file_errors != 0) finish_run("bad input files");

    // Stop once every command has run and the source is empty
    if (ended && source_idle && apb_idle && !stopping) begin
      $display("[tb] t=%0d end of commands and beats", clock_index);
      stopping <= 1'b1;
    end
  end

  // Stop between edges, so the loggers have seen the last clock
  always @(negedge clk) begin
    if (stopping) finish_run("");
  end

  // Report a run that the simulator ended at its own error limit
  final begin
    if (!verdict_given)
      $display("FAIL slk_tb_analyzer_top: ended by the simulator before the verdict");
  end

endmodule
