// Cross-talk and veto filter testbench

module slk_tb_filter_top;

  localparam int unsigned PROGRESS_CLOCKS = 100000;
  localparam int unsigned ERROR_LIMIT = 100;
  // Clocks from an arrival to the first output beat, L_FILTER, with margin
  localparam int unsigned L_QUIET = 8;

  // Clock, 2 ns
  logic                    clk;

  // Design ports
  logic                    rst_n;
  logic                    s_axis_tvalid;
  logic                    s_axis_tready;
  logic            [127:0] s_axis_tdata;
  logic                    s_axis_tlast;
  logic                    m_axis_tvalid;
  logic                    m_axis_tready;
  logic            [127:0] m_axis_tdata;
  logic                    m_axis_tlast;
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
  logic            [  7:0] ready_percent;
  logic                    ended;

  // Results of the models and loggers
  logic                    source_idle;
  logic                    apb_idle;
  int                      sequencer_errors;
  int                      source_beats;
  int                      source_gaps;
  int                      source_stalls;
  int                      source_file_errors;
  int                      source_errors;
  int                      apb_errors;
  int                      input_beats;
  int                      input_errors;
  int                      output_beats;
  int                      output_stalls;
  int                      output_errors;
  int                      irq_changes;
  int                      irq_errors;
  int                      read_count;
  int                      write_count;
  int                      error_responses;
  int                      abandoned_count;
  int                      worst_waits;
  logic                    stopping;
  int unsigned             output_quiet;
  longint unsigned         max_clocks;
  int unsigned             progress_clocks;
  bit                      verdict_given = 1'b0;

  initial clk = 1'b0;
  always #1 clk = !clk;

  slk_filter_top `ifdef SLK_TB_CHANNEL_COUNT_W #(.CHANNEL_COUNT_W(`SLK_TB_CHANNEL_COUNT_W)) `endif u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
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
      .sync_start(),
      .ready_percent(ready_percent),
      .ended(ended),
      .error_count(sequencer_errors)
  );

  // Every address has the same wait states, so the master has no window
  slk_tb_companion_apb_master #(
      .LOG_NAME ("filter_apb.txt"),
      .SEED_MASK(32'h0F17_7E55)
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
      .register_accesses(),
      .window_accesses(),
      .worst_register_waits(worst_waits),
      .worst_window_waits(),
      .error_count(apb_errors)
  );

  slk_tb_filter_source #(
      .SEED_MASK(32'h5EED_9A95)
  ) u_source (
      .clk(clk),
      .rst_n(rst_n),
      .clock_index(clock_index),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .tdata(s_axis_tdata),
      .tlast(s_axis_tlast),
      .idle(source_idle),
      .beat_count(source_beats),
      .gap_count(source_gaps),
      .stall_clocks(source_stalls),
      .file_errors(source_file_errors),
      .error_count(source_errors)
  );

  slk_tb_beat_logger u_input_logger (
      .clk(clk),
      .rst_n(rst_n),
      .clock_index(clock_index),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .tdata(s_axis_tdata),
      .tlast(s_axis_tlast),
      .beat_count(input_beats),
      .error_count(input_errors)
  );

  slk_tb_filter_sink #(
      .SEED_MASK(32'h5A17_0C3D)
  ) u_sink (
      .clk(clk),
      .rst_n(rst_n),
      .clock_index(clock_index),
      .ready_percent(ready_percent),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .tdata(m_axis_tdata),
      .tlast(m_axis_tlast),
      .input_ready(s_axis_tready),
      .beat_count(output_beats),
      .stall_count(output_stalls),
      .error_count(output_errors)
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
    return sequencer_errors + source_file_errors + source_errors + apb_errors + input_errors + output_errors +
        irq_errors;
  endfunction

  // Close the logs and give the verdict
  task automatic finish_run(input string reason);
    int unreached;
    verdict_given = 1'b1;
    u_apb_master.close_log();
    u_input_logger.close_log();
    u_irq_logger.close_log();
    u_sink.close_logs();
    unreached = reason.len() == 0 ? u_source.unreached_beats() : 0;
    $display("[tb] %0d clocks, %0d input beats (%0d after a gap, %0d clocks held by tready), %0d output beats",
             clock_total, input_beats, source_gaps, source_stalls, output_beats);
    $display("[tb] %0d output stalls, %0d irq changes, %0d reads, %0d writes, %0d error responses",
             output_stalls, irq_changes, read_count, write_count, error_responses);
    $display("[tb] worst wait states %0d", worst_waits);
    if (abandoned_count != 0) $display("[tb] %0d accesses abandoned by reset", abandoned_count);
    if (unreached != 0)
      $display("ERROR %0d beats lie in reset segments the run never reached", unreached);
    if (reason.len() != 0 || total_errors() != 0 || unreached != 0) begin
      if (reason.len() != 0) $display("FAIL slk_tb_filter_top: %0d errors, %s", total_errors(), reason);
      else $display("FAIL slk_tb_filter_top: %0d errors", total_errors());
      $fatal(1, "testbench failed");
    end
    $display("PASS slk_tb_filter_top");
    $finish;
  endtask

  initial begin
    stopping = 1'b0;
    output_quiet = 0;
    if (!$value$plusargs("max_clocks=%d", max_clocks)) max_clocks = 2_000_000;
    if (!$value$plusargs("progress=%d", progress_clocks)) progress_clocks = PROGRESS_CLOCKS;
    $display("[tb] cycle limit %0d", max_clocks);
  end

  // Report progress, watch the cycle limit and end the run
  always @(posedge clk) begin
    if (progress_clocks != 0 && clock_total != 0 && clock_total % 64'(progress_clocks) == 0) begin
      $display("[tb] clock %0d: t=%0d, %0d input beats, %0d output beats, %0d reads, %0d writes",
               clock_total, clock_index, input_beats, output_beats, read_count, write_count);
    end
    if (clock_total >= max_clocks) finish_run("cycle limit reached");
    if (total_errors() >= ERROR_LIMIT) finish_run("error limit reached");
    if (sequencer_errors + source_file_errors != 0) finish_run("bad input files");

    // Stop once every command has run, the source is empty and the output has been quiet a while
    output_quiet <= m_axis_tvalid === 1'b1 ? 0 : output_quiet + 1;
    if (ended && source_idle && apb_idle && output_quiet > 2 * L_QUIET && !stopping) begin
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
    if (!verdict_given) $display("FAIL slk_tb_filter_top: ended by the simulator before the verdict");
  end

endmodule
