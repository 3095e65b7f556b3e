// Gain engine testbench

module slk_tb_gain_top;

  localparam int unsigned CHANNELS = 16;
  localparam int unsigned CODE_W = 16;
  localparam logic [CODE_W-1:0] CODE_RESET = 16'h8000;
  localparam int unsigned PROGRESS_CLOCKS = 100000;

  // Clock, 2 ns
  logic                         clk;

  // Design ports
  logic                         rst_n;
  logic                         s_axis_tvalid;
  logic                         s_axis_tready;
  logic [                127:0] s_axis_tdata;
  logic                         s_axis_tlast;
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic [                 15:0] paddr;
  logic [                 31:0] pwdata;
  logic [                  3:0] pstrb;
  logic [                  2:0] pprot;
  logic [                 31:0] prdata;
  logic                         pready;
  logic                         pslverr;
  logic                         irq;
  logic [CHANNELS*CODE_W-1:0] gain_code;
  logic [         CHANNELS-1:0] gain_strobe;

  // Sequencer requests
  logic [                 63:0] clock_index;
  logic [                 63:0] clock_total;
  logic                         apb_start;
  logic                         apb_write;
  logic                         apb_expect_error;
  logic                         apb_check_status;
  logic                         apb_check_data;
  logic [                 15:0] apb_addr;
  logic [                 31:0] apb_wdata;
  logic [                  3:0] apb_strb;
  logic [                 31:0] apb_expected;
  logic [                 31:0] apb_mask;
  logic [                 31:0] apb_line;
  logic                         sync_start;
  logic [                  7:0] ready_percent;
  logic                         ended;

  // Results of the models
  logic                         source_idle;
  logic                         apb_idle;
  int                           sequencer_errors;
  int                           source_errors;
  int                           beat_file_errors;
  int                           apb_errors;
  int                           beat_errors;
  int                           irq_errors;
  int                           code_errors;
  int                           offered_beats;
  int                           logged_beats;
  int                           irq_changes;
  int                           strobe_clocks;
  int                           strobe_count;
  int                           read_count;
  int                           write_count;
  int                           error_responses;
  int                           worst_waits;
  int                           abandoned_count;
  int                           register_accesses;
  int                           window_accesses;
  int                           worst_window_waits;
  logic                         stopping;
  longint unsigned              max_clocks;
  int unsigned                  progress_clocks;

  initial clk = 1'b0;
  always #1 clk = !clk;

  slk_gain_top u_dut (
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
      .irq(irq),
      .gain_code(gain_code),
      .gain_strobe(gain_strobe)
  );

  slk_tb_sequencer u_sequencer (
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

  slk_tb_companion_apb_master #(
      .LOG_NAME ("gain_apb.txt"),
      .SEED_MASK(32'h5A17_C0DE)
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
      .error_responses(error_responses),
      .abandoned_count(abandoned_count),
      .register_accesses(register_accesses),
      .window_accesses(window_accesses),
      .worst_register_waits(worst_waits),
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

  slk_tb_gain_code_logger #(
      .CHANNELS  (CHANNELS),
      .CODE_W    (CODE_W),
      .CODE_RESET(CODE_RESET)
  ) u_code_logger (
      .clk(clk),
      .rst_n(rst_n),
      .clock_index(clock_index),
      .gain_code(gain_code),
      .gain_strobe(gain_strobe),
      .strobe_clocks(strobe_clocks),
      .strobe_count(strobe_count),
      .error_count(code_errors)
  );

  function automatic int total_errors();
    return sequencer_errors + beat_file_errors + source_errors + apb_errors + beat_errors +
        irq_errors + code_errors;
  endfunction

  // Close the logs and give the verdict
  task automatic finish_run(input string reason);
    int unreached;
    u_apb_master.close_log();
    u_beat_logger.close_log();
    u_irq_logger.close_log();
    u_code_logger.close_log();
    unreached = reason.len() == 0 ? u_axis_source.unreached_beats() : 0;
    $display("[tb] %0d clocks, %0d beats, %0d irq changes, %0d reads, %0d writes, %0d error responses",
             clock_total, logged_beats, irq_changes, read_count, write_count, error_responses);
    $display("[tb] %0d strobes in %0d clocks, worst wait states %0d", strobe_count, strobe_clocks,
             worst_waits);
    if (abandoned_count != 0) $display("[tb] %0d accesses abandoned by reset", abandoned_count);
    if (unreached != 0)
      $display("ERROR %0d beats lie in reset segments the run never reached", unreached);
    if (reason.len() != 0 || total_errors() != 0 || unreached != 0) begin
      if (reason.len() != 0) $display("FAIL slk_tb_gain_top: %0d errors, %s", total_errors(), reason);
      else $display("FAIL slk_tb_gain_top: %0d errors", total_errors());
      $fatal(1, "testbench failed");
    end
    $display("PASS slk_tb_gain_top");
    $finish;
  endtask

  initial begin
    stopping = 1'b0;
    if (!$value$plusargs("max_clocks=%d", max_clocks)) max_clocks = 2_000_000;
    if (!$value$plusargs("progress=%d", progress_clocks)) progress_clocks = PROGRESS_CLOCKS;
    $display("[tb] cycle limit %0d", max_clocks);
  end

  // Report progress, watch the cycle limit and end the run
  always @(posedge clk) begin
    if (progress_clocks != 0 && clock_total != 0 && clock_total % 64'(progress_clocks) == 0) begin
      $display("[tb] clock %0d: t=%0d, %0d beats, %0d strobes, %0d reads, %0d writes", clock_total,
               clock_index, logged_beats, strobe_count, read_count, write_count);
    end
    if (clock_total >= max_clocks) finish_run("cycle limit reached");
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

endmodule
