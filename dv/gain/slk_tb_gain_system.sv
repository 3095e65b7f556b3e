// Discriminator and gain engine system testbench

module slk_tb_gain_system;

  localparam int unsigned NUM_CHANNELS = 16;
  localparam int unsigned CODE_W = 16;
  localparam logic [CODE_W-1:0] CODE_RESET = 16'h8000;
  localparam int unsigned DRAIN_CLOCKS = 2000;
  localparam int unsigned PROGRESS_CLOCKS = 20000;
  localparam int unsigned ERROR_LIMIT = 100;

  // Clock, 2 ns
  logic                                      clk;

  // Discriminator ports
  logic                                      rst_n;
  logic            [    14*NUM_CHANNELS-1:0] adc_data;
  logic            [       NUM_CHANNELS-1:0] adc_valid;
  logic            [       NUM_CHANNELS-1:0] adc_over_range;
  logic                                      sync_in;
  logic                                      psel;
  logic                                      penable;
  logic                                      pwrite;
  logic            [                   15:0] paddr;
  logic            [                   31:0] pwdata;
  logic            [                    3:0] pstrb;
  logic            [                    2:0] pprot;
  logic            [                   31:0] prdata;
  logic                                      pready;
  logic                                      pslverr;
  logic                                      m_axis_tvalid;
  logic                                      m_axis_tready;
  logic            [                  127:0] m_axis_tdata;
  logic                                      m_axis_tlast;

  // Gain engine ports
  logic                                      gain_rst_n;
  logic                                      s_axis_tvalid;
  logic                                      s_axis_tready;
  logic            [                  127:0] s_axis_tdata;
  logic                                      s_axis_tlast;
  logic                                      gain_psel;
  logic                                      gain_penable;
  logic                                      gain_pwrite;
  logic            [                   15:0] gain_paddr;
  logic            [                   31:0] gain_pwdata;
  logic            [                    3:0] gain_pstrb;
  logic            [                    2:0] gain_pprot;
  logic            [                   31:0] gain_prdata;
  logic                                      gain_pready;
  logic                                      gain_pslverr;
  logic                                      irq;
  logic            [NUM_CHANNELS*CODE_W-1:0] gain_code;
  logic            [       NUM_CHANNELS-1:0] gain_strobe;

  // Discriminator sequencer requests
  logic            [                   63:0] clock_index;
  logic            [                   63:0] clock_total;
  logic                                      apb_start;
  logic                                      apb_write;
  logic                                      apb_expect_error;
  logic                                      apb_check_status;
  logic                                      apb_check_data;
  logic            [                   15:0] apb_addr;
  logic            [                   31:0] apb_wdata;
  logic            [                    3:0] apb_strb;
  logic            [                   31:0] apb_expected;
  logic            [                   31:0] apb_mask;
  logic            [                   31:0] apb_line;
  logic                                      sync_start;
  logic            [                    7:0] ready_percent;
  logic                                      ended;

  // Gain engine sequencer requests
  logic            [                   63:0] gain_clock_index;
  logic            [                   63:0] gain_clock_total;
  logic                                      gain_apb_start;
  logic                                      gain_apb_write;
  logic                                      gain_apb_expect_error;
  logic                                      gain_apb_check_status;
  logic                                      gain_apb_check_data;
  logic            [                   15:0] gain_apb_addr;
  logic            [                   31:0] gain_apb_wdata;
  logic            [                    3:0] gain_apb_strb;
  logic            [                   31:0] gain_apb_expected;
  logic            [                   31:0] gain_apb_mask;
  logic            [                   31:0] gain_apb_line;
  logic                                      gain_sync_start;
  logic            [                    7:0] gain_ready_percent;
  logic                                      gain_ended;

  // Results of the models
  int                                        sequencer_errors;
  int                                        lane_errors;
  int                                        apb_errors;
  int                                        sink_errors;
  int                                        line_count;
  int                                        read_count;
  int                                        write_count;
  int                                        record_count;
  int                                        gain_sequencer_errors;
  int                                        gain_apb_errors;
  int                                        beat_errors;
  int                                        irq_errors;
  int                                        code_errors;
  int                                        logged_beats;
  int                                        irq_changes;
  int                                        strobe_clocks;
  int                                        strobe_count;
  int                                        gain_reads;
  int                                        gain_writes;
  int                                        gain_error_responses;
  int                                        worst_waits;
  logic                                      gain_apb_idle;
  logic                                      stopping;
  bit                                        verdict_given = 1'b0;
  longint unsigned                           max_clocks;
  int unsigned                               progress_clocks;
  int unsigned                               drain_clocks;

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

  // Broadcast: the engine takes a beat in the clock the readout takes it
  assign s_axis_tvalid = m_axis_tvalid && m_axis_tready;
  assign s_axis_tdata  = m_axis_tdata;
  assign s_axis_tlast  = m_axis_tlast;

  slk_gain_top u_gain (
      .clk(clk),
      .rst_n(gain_rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .psel(gain_psel),
      .penable(gain_penable),
      .pwrite(gain_pwrite),
      .paddr(gain_paddr),
      .pwdata(gain_pwdata),
      .pstrb(gain_pstrb),
      .pprot(gain_pprot),
      .prdata(gain_prdata),
      .pready(gain_pready),
      .pslverr(gain_pslverr),
      .irq(irq),
      .gain_code(gain_code),
      .gain_strobe(gain_strobe)
  );

  // Discriminator side, with the pulses scaled by the engine's codes
  slk_tb_sequencer #(
      .COMMAND_FILE("top_cmds.txt")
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

  slk_tb_gain_system_lanes #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CODE_W(CODE_W),
      .CODE_CENTER(int'(CODE_RESET))
  ) u_lanes (
      .clk(clk),
      .rst_n(rst_n),
      .clock_index(clock_index),
      .gain_code(gain_code),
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

  // Gain engine side, with its own commands and reset
  slk_tb_sequencer u_gain_sequencer (
      .clk(clk),
      .rst_n(gain_rst_n),
      .clock_index(gain_clock_index),
      .clock_total(gain_clock_total),
      .apb_start(gain_apb_start),
      .apb_write(gain_apb_write),
      .apb_expect_error(gain_apb_expect_error),
      .apb_check_status(gain_apb_check_status),
      .apb_check_data(gain_apb_check_data),
      .apb_addr(gain_apb_addr),
      .apb_wdata(gain_apb_wdata),
      .apb_strb(gain_apb_strb),
      .apb_expected(gain_apb_expected),
      .apb_mask(gain_apb_mask),
      .apb_line(gain_apb_line),
      .sync_start(gain_sync_start),
      .ready_percent(gain_ready_percent),
      .ended(gain_ended),
      .error_count(gain_sequencer_errors)
  );

  slk_tb_companion_apb_master #(
      .LOG_NAME ("gain_apb.txt"),
      .SEED_MASK(32'h5A17_C0DE)
  ) u_gain_apb_master (
      .clk(clk),
      .rst_n(gain_rst_n),
      .clock_index(gain_clock_index),
      .start(gain_apb_start),
      .request_write(gain_apb_write),
      .request_expect_error(gain_apb_expect_error),
      .request_check_status(gain_apb_check_status),
      .request_check_data(gain_apb_check_data),
      .request_addr(gain_apb_addr),
      .request_wdata(gain_apb_wdata),
      .request_strb(gain_apb_strb),
      .request_expected(gain_apb_expected),
      .request_mask(gain_apb_mask),
      .request_line(gain_apb_line),
      .psel(gain_psel),
      .penable(gain_penable),
      .pwrite(gain_pwrite),
      .paddr(gain_paddr),
      .pwdata(gain_pwdata),
      .pstrb(gain_pstrb),
      .pprot(gain_pprot),
      .prdata(gain_prdata),
      .pready(gain_pready),
      .pslverr(gain_pslverr),
      .idle(gain_apb_idle),
      .read_count(gain_reads),
      .write_count(gain_writes),
      .error_responses(gain_error_responses),
      .abandoned_count(),
      .register_accesses(),
      .window_accesses(),
      .worst_register_waits(worst_waits),
      .worst_window_waits(),
      .error_count(gain_apb_errors)
  );

  slk_tb_beat_logger u_beat_logger (
      .clk(clk),
      .rst_n(gain_rst_n),
      .clock_index(gain_clock_index),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .tdata(s_axis_tdata),
      .tlast(s_axis_tlast),
      .beat_count(logged_beats),
      .error_count(beat_errors)
  );

  slk_tb_irq_logger u_irq_logger (
      .clk(clk),
      .rst_n(gain_rst_n),
      .clock_index(gain_clock_index),
      .irq(irq),
      .change_count(irq_changes),
      .error_count(irq_errors)
  );

  slk_tb_gain_code_logger #(
      .CHANNELS  (NUM_CHANNELS),
      .CODE_W    (CODE_W),
      .CODE_RESET(CODE_RESET)
  ) u_code_logger (
      .clk(clk),
      .rst_n(gain_rst_n),
      .clock_index(gain_clock_index),
      .gain_code(gain_code),
      .gain_strobe(gain_strobe),
      .strobe_clocks(strobe_clocks),
      .strobe_count(strobe_count),
      .error_count(code_errors)
  );

  function automatic int input_errors();
    return sequencer_errors + lane_errors + gain_sequencer_errors;
  endfunction

  function automatic int total_errors();
    return input_errors() + apb_errors + sink_errors + gain_apb_errors + beat_errors + irq_errors +
        code_errors;
  endfunction

  // Close the logs and give the verdict
  task automatic finish_run(input string reason);
    verdict_given = 1'b1;
    u_apb_master.close_log();
    u_axis_sink.close_log();
    u_gain_apb_master.close_log();
    u_beat_logger.close_log();
    u_irq_logger.close_log();
    u_code_logger.close_log();
    u_lanes.close_log();
    $display("[tb] %0d clocks, %0d stimulus lines, %0d records, %0d reads, %0d writes",
             clock_total, line_count, record_count, read_count, write_count);
    $display(
        "[tb] gain engine: %0d beats, %0d strobes in %0d clocks, %0d irq changes, %0d reads, %0d writes",
        logged_beats, strobe_count, strobe_clocks, irq_changes, gain_reads, gain_writes);
    $display("[tb] gain engine: %0d error responses, worst wait states %0d", gain_error_responses,
             worst_waits);
    if (reason.len() != 0 || total_errors() != 0) begin
      if (reason.len() != 0)
        $display("FAIL slk_tb_gain_system: %0d errors, %s", total_errors(), reason);
      else $display("FAIL slk_tb_gain_system: %0d errors", total_errors());
      $fatal(1, "testbench failed");
    end
    $display("PASS slk_tb_gain_system");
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
      $display("[tb] clock %0d: t=%0d, %0d records, %0d engine beats, %0d strobes", clock_total,
               clock_index, record_count, logged_beats, strobe_count);
    end
    if (clock_total >= max_clocks) finish_run("cycle limit reached");
    if (total_errors() >= ERROR_LIMIT) finish_run("error limit reached");
    if (input_errors() != 0) finish_run("bad input files");

    // Drain after both END commands until the output has been idle long enough
    drain_clocks <= !ended || m_axis_tvalid !== 1'b0 ? 0 : drain_clocks + 1;
    if (drain_clocks >= DRAIN_CLOCKS && gain_ended && gain_apb_idle && !stopping) begin
      $display("[tb] t=%0d end of both command files and of the output", gain_clock_index);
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
      $display("FAIL slk_tb_gain_system: ended by the simulator before the verdict");
  end

endmodule
