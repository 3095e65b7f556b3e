// Discriminator and multiplicity analyzer system testbench

module slk_tb_system;

  localparam int unsigned NUM_CHANNELS = 16;
  localparam int unsigned DRAIN_CLOCKS = 2000;
  localparam int unsigned PROGRESS_CLOCKS = 10000;
  localparam int unsigned ERROR_LIMIT = 100;
  localparam logic [15:0] WINDOW_LOW = 16'h1000;
  localparam logic [15:0] WINDOW_HIGH = 16'h2000;
  localparam int unsigned WINDOW_ACCESS_CLOCKS = 6;

  // Clock, 2 ns
  logic                                  clk;

  // Discriminator ports
  logic                                  rst_n;
  logic            [14*NUM_CHANNELS-1:0] adc_data;
  logic            [   NUM_CHANNELS-1:0] adc_valid;
  logic            [   NUM_CHANNELS-1:0] adc_over_range;
  logic                                  sync_in;
  logic                                  psel;
  logic                                  penable;
  logic                                  pwrite;
  logic            [               15:0] paddr;
  logic            [               31:0] pwdata;
  logic            [                3:0] pstrb;
  logic            [                2:0] pprot;
  logic            [               31:0] prdata;
  logic                                  pready;
  logic                                  pslverr;
  logic                                  m_axis_tvalid;
  logic                                  m_axis_tready;
  logic            [              127:0] m_axis_tdata;
  logic                                  m_axis_tlast;

  // Analyzer ports
  logic                                  analyzer_rst_n;
  logic                                  s_axis_tvalid;
  logic                                  s_axis_tready;
  logic            [              127:0] s_axis_tdata;
  logic                                  s_axis_tlast;
  logic                                  analyzer_psel;
  logic                                  analyzer_penable;
  logic                                  analyzer_pwrite;
  logic            [               15:0] analyzer_paddr;
  logic            [               31:0] analyzer_pwdata;
  logic            [                3:0] analyzer_pstrb;
  logic            [                2:0] analyzer_pprot;
  logic            [               31:0] analyzer_prdata;
  logic                                  analyzer_pready;
  logic                                  analyzer_pslverr;
  logic                                  irq;

  // Discriminator sequencer requests
  logic            [               63:0] clock_index;
  logic            [               63:0] clock_total;
  logic                                  apb_start;
  logic                                  apb_write;
  logic                                  apb_expect_error;
  logic                                  apb_check_status;
  logic                                  apb_check_data;
  logic            [               15:0] apb_addr;
  logic            [               31:0] apb_wdata;
  logic            [                3:0] apb_strb;
  logic            [               31:0] apb_expected;
  logic            [               31:0] apb_mask;
  logic            [               31:0] apb_line;
  logic                                  sync_start;
  logic            [                7:0] ready_percent;
  logic                                  ended;

  // Analyzer sequencer requests
  logic            [               63:0] analyzer_clock_index;
  logic            [               63:0] analyzer_clock_total;
  logic                                  analyzer_apb_start;
  logic                                  analyzer_apb_write;
  logic                                  analyzer_apb_expect_error;
  logic                                  analyzer_apb_check_status;
  logic                                  analyzer_apb_check_data;
  logic            [               15:0] analyzer_apb_addr;
  logic            [               31:0] analyzer_apb_wdata;
  logic            [                3:0] analyzer_apb_strb;
  logic            [               31:0] analyzer_apb_expected;
  logic            [               31:0] analyzer_apb_mask;
  logic            [               31:0] analyzer_apb_line;
  logic                                  analyzer_sync_start;
  logic            [                7:0] analyzer_ready_percent;
  logic                                  analyzer_ended;

  // Results of the models
  int                                    sequencer_errors;
  int                                    lane_errors;
  int                                    apb_errors;
  int                                    sink_errors;
  int                                    line_count;
  int                                    read_count;
  int                                    write_count;
  int                                    record_count;
  int                                    analyzer_sequencer_errors;
  int                                    analyzer_apb_errors;
  int                                    beat_errors;
  int                                    irq_errors;
  int                                    logged_beats;
  int                                    irq_changes;
  int                                    analyzer_reads;
  int                                    analyzer_writes;
  int                                    register_accesses;
  int                                    window_accesses;
  int                                    worst_register_waits;
  int                                    worst_window_waits;
  logic                                  analyzer_apb_idle;
  logic                                  stopping;
  bit                                    verdict_given = 1'b0;
  longint unsigned                       max_clocks;
  int unsigned                           progress_clocks;
  int unsigned                           drain_clocks;

  initial clk = 1'b0;
  always #1 clk = !clk;

  slk_top #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_data(adc_data),
      .adc_valid(adc_valid),
      .adc_over_range(adc_over_range),
      .sync_in(sync_in),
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
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast)
  );

  // Broadcast: the analyzer takes a beat in the clock the readout takes it
  assign s_axis_tvalid = m_axis_tvalid && m_axis_tready;
  assign s_axis_tdata  = m_axis_tdata;
  assign s_axis_tlast  = m_axis_tlast;

  slk_analyzer_top u_analyzer (
      .clk(clk),
      .rst_n(analyzer_rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .psel(analyzer_psel),
      .penable(analyzer_penable),
      .pwrite(analyzer_pwrite),
      .paddr(analyzer_paddr),
      .pwdata(analyzer_pwdata),
      .pstrb(analyzer_pstrb),
      .pprot(analyzer_pprot),
      .prdata(analyzer_prdata),
      .pready(analyzer_pready),
      .pslverr(analyzer_pslverr),
      .irq(irq)
  );

  // Discriminator side, as in the block testbench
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

  slk_tb_adc_lanes #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_adc_lanes (
      .rst_n(rst_n),
      .clock_index(clock_index),
      .adc_data(adc_data),
      .adc_valid(adc_valid),
      .adc_over_range(adc_over_range),
      .line_count(line_count),
      .error_count(lane_errors)
  );

  slk_tb_apb_master u_apb_master (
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
      .read_count(read_count),
      .write_count(write_count),
      .error_count(apb_errors)
  );

  slk_tb_axis_sink u_axis_sink (
      .clk(clk),
      .rst_n(rst_n),
      .clock_index(clock_index),
      .ready_percent(ready_percent),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .tdata(m_axis_tdata),
      .tlast(m_axis_tlast),
      .sync_in(sync_in),
      .record_count(record_count),
      .error_count(sink_errors)
  );

  slk_tb_sync_driver u_sync_driver (
      .clk(clk),
      .start(sync_start),
      .sync_in(sync_in)
  );

  // Analyzer side, with its own commands and reset
  slk_tb_sequencer #(
      .COMMAND_FILE("analyzer_cmds.txt"),
      .LONG_ACCESS_LOW(32'(WINDOW_LOW)),
      .LONG_ACCESS_HIGH(32'(WINDOW_HIGH)),
      .LONG_ACCESS_CLOCKS(WINDOW_ACCESS_CLOCKS)
  ) u_analyzer_sequencer (
      .clk(clk),
      .rst_n(analyzer_rst_n),
      .clock_index(analyzer_clock_index),
      .clock_total(analyzer_clock_total),
      .apb_start(analyzer_apb_start),
      .apb_write(analyzer_apb_write),
      .apb_expect_error(analyzer_apb_expect_error),
      .apb_check_status(analyzer_apb_check_status),
      .apb_check_data(analyzer_apb_check_data),
      .apb_addr(analyzer_apb_addr),
      .apb_wdata(analyzer_apb_wdata),
      .apb_strb(analyzer_apb_strb),
      .apb_expected(analyzer_apb_expected),
      .apb_mask(analyzer_apb_mask),
      .apb_line(analyzer_apb_line),
      .sync_start(analyzer_sync_start),
      .ready_percent(analyzer_ready_percent),
      .ended(analyzer_ended),
      .error_count(analyzer_sequencer_errors)
  );

  slk_tb_companion_apb_master #(
      .LOG_NAME("analyzer_apb.txt"),
      .SEED_MASK(32'h3C1A_77E5),
      .WINDOW_LOW(WINDOW_LOW),
      .WINDOW_HIGH(WINDOW_HIGH),
      .ABANDON_ALLOWED(1'b0)
  ) u_analyzer_apb_master (
      .clk(clk),
      .rst_n(analyzer_rst_n),
      .clock_index(analyzer_clock_index),
      .start(analyzer_apb_start),
      .request_write(analyzer_apb_write),
      .request_expect_error(analyzer_apb_expect_error),
      .request_check_status(analyzer_apb_check_status),
      .request_check_data(analyzer_apb_check_data),
      .request_addr(analyzer_apb_addr),
      .request_wdata(analyzer_apb_wdata),
      .request_strb(analyzer_apb_strb),
      .request_expected(analyzer_apb_expected),
      .request_mask(analyzer_apb_mask),
      .request_line(analyzer_apb_line),
      .psel(analyzer_psel),
      .penable(analyzer_penable),
      .pwrite(analyzer_pwrite),
      .paddr(analyzer_paddr),
      .pwdata(analyzer_pwdata),
      .pstrb(analyzer_pstrb),
      .pprot(analyzer_pprot),
      .prdata(analyzer_prdata),
      .pready(analyzer_pready),
      .pslverr(analyzer_pslverr),
      .idle(analyzer_apb_idle),
      .read_count(analyzer_reads),
      .write_count(analyzer_writes),
      .error_responses(),
      .abandoned_count(),
      .register_accesses(register_accesses),
      .window_accesses(window_accesses),
      .worst_register_waits(worst_register_waits),
      .worst_window_waits(worst_window_waits),
      .error_count(analyzer_apb_errors)
  );

  slk_tb_beat_logger u_beat_logger (
      .clk(clk),
      .rst_n(analyzer_rst_n),
      .clock_index(analyzer_clock_index),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .tdata(s_axis_tdata),
      .tlast(s_axis_tlast),
      .beat_count(logged_beats),
      .error_count(beat_errors)
  );

  slk_tb_irq_logger u_irq_logger (
      .clk(clk),
      .rst_n(analyzer_rst_n),
      .clock_index(analyzer_clock_index),
      .irq(irq),
      .change_count(irq_changes),
      .error_count(irq_errors)
  );

  function automatic int input_errors();
    return sequencer_errors + lane_errors + analyzer_sequencer_errors;
  endfunction

  function automatic int total_errors();
    return input_errors() + apb_errors + sink_errors + analyzer_apb_errors + beat_errors + irq_errors;
  endfunction

  // Close the logs and give the verdict
  task automatic finish_run(input string reason);
    verdict_given = 1'b1;
    u_apb_master.close_log();
    u_axis_sink.close_log();
    u_analyzer_apb_master.close_log();
    u_beat_logger.close_log();
    u_irq_logger.close_log();
    $display("[tb] %0d clocks, %0d stimulus lines, %0d records, %0d reads, %0d writes",
             clock_total, line_count, record_count, read_count, write_count);
    $display("[tb] analyzer: %0d beats, %0d irq changes, %0d reads, %0d writes", logged_beats,
             irq_changes, analyzer_reads, analyzer_writes);
    $display("[tb] wait states: %0d register accesses, worst %0d; %0d window accesses, worst %0d",
             register_accesses, worst_register_waits, window_accesses, worst_window_waits);
    if (reason.len() != 0 || total_errors() != 0) begin
      if (reason.len() != 0) $display("FAIL slk_tb_system: %0d errors, %s", total_errors(), reason);
      else $display("FAIL slk_tb_system: %0d errors", total_errors());
      $fatal(1, "testbench failed");
    end
    $display("PASS slk_tb_system");
    $finish;
  endtask

  initial begin
    drain_clocks = 0;
    stopping = 1'b0;
    if (!$value$plusargs("max_clocks=%d", max_clocks)) max_clocks = 2_000_000;
    if (!$value$plusargs("progress=%d", progress_clocks)) progress_clocks = PROGRESS_CLOCKS;
    $display("[tb] cycle limit %0d", max_clocks);
  end

  // Progress, watchdog and the end of the run
  always @(posedge clk) begin
    if (progress_clocks != 0 && clock_total != 0 && clock_total % 64'(progress_clocks) == 0) begin
      $display("[tb] clock %0d: t=%0d, %0d records, %0d analyzer beats, %0d analyzer reads",
               clock_total, clock_index, record_count, logged_beats, analyzer_reads);
    end
    if (clock_total >= max_clocks) finish_run("cycle limit reached");
    if (total_errors() >= ERROR_LIMIT) finish_run("error limit reached");
    if (input_errors() != 0) finish_run("bad input files");

    // Drain after both END commands until the output has been idle long enough
    drain_clocks <= !ended || m_axis_tvalid !== 1'b0 ? 0 : drain_clocks + 1;
    if (drain_clocks >= DRAIN_CLOCKS && analyzer_ended && analyzer_apb_idle && !stopping) begin
      $display("[tb] t=%0d end of both command files and of the output", analyzer_clock_index);
      stopping <= 1'b1;
    end
  end

  // Stop between edges, so the loggers have seen the last clock
  always @(negedge clk) begin
    if (stopping) finish_run("");
  end

  // Report a run that the simulator ended at its own error limit
  final begin
    if (!verdict_given) $display("FAIL slk_tb_system: ended by the simulator before the verdict");
  end

endmodule
