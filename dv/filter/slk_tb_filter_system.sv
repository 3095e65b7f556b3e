// Filter and multiplicity analyzer system testbench

module slk_tb_filter_system;

  localparam int unsigned PROGRESS_CLOCKS = 50000;
  localparam int unsigned ERROR_LIMIT = 100;
  localparam int unsigned QUIET_CLOCKS = 16;
  localparam logic [15:0] WINDOW_LOW = 16'h1000;
  localparam logic [15:0] WINDOW_HIGH = 16'h2000;
  localparam int unsigned WINDOW_ACCESS_CLOCKS = 6;

  // Clock, 2 ns
  logic                    clk;

  // Filter ports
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

  // Analyzer ports
  logic                    analyzer_rst_n;
  logic                    analyzer_tvalid;
  logic                    analyzer_tready;
  logic            [127:0] analyzer_tdata;
  logic                    analyzer_tlast;
  logic                    analyzer_psel;
  logic                    analyzer_penable;
  logic                    analyzer_pwrite;
  logic            [ 15:0] analyzer_paddr;
  logic            [ 31:0] analyzer_pwdata;
  logic            [  3:0] analyzer_pstrb;
  logic            [  2:0] analyzer_pprot;
  logic            [ 31:0] analyzer_prdata;
  logic                    analyzer_pready;
  logic                    analyzer_pslverr;
  logic                    analyzer_irq;

  // Filter sequencer requests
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

  // Analyzer sequencer requests
  logic            [ 63:0] analyzer_clock_index;
  logic            [ 63:0] analyzer_clock_total;
  logic                    analyzer_apb_start;
  logic                    analyzer_apb_write;
  logic                    analyzer_apb_expect_error;
  logic                    analyzer_apb_check_status;
  logic                    analyzer_apb_check_data;
  logic            [ 15:0] analyzer_apb_addr;
  logic            [ 31:0] analyzer_apb_wdata;
  logic            [  3:0] analyzer_apb_strb;
  logic            [ 31:0] analyzer_apb_expected;
  logic            [ 31:0] analyzer_apb_mask;
  logic            [ 31:0] analyzer_apb_line;
  logic                    analyzer_ended;

  // Results of the models and loggers
  logic                    source_idle;
  logic                    apb_idle;
  logic                    analyzer_apb_idle;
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
  int                      worst_waits;
  int                      analyzer_sequencer_errors;
  int                      analyzer_apb_errors;
  int                      analyzer_reads;
  int                      analyzer_writes;
  int                      register_accesses;
  int                      window_accesses;
  int                      worst_register_waits;
  int                      worst_window_waits;
  int                      analyzer_beats;
  int                      analyzer_irq_changes;
  int                      analyzer_log_errors;
  logic                    stopping;
  int unsigned             output_quiet;
  longint unsigned         max_clocks;
  int unsigned             progress_clocks;
  bit                      verdict_given = 1'b0;

  initial clk = 1'b0;
  always #1 clk = !clk;

  slk_filter_top u_filter (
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

  // Broadcast: the analyzer takes a beat in the clock the readout takes it
  assign analyzer_tvalid = m_axis_tvalid && m_axis_tready;
  assign analyzer_tdata  = m_axis_tdata;
  assign analyzer_tlast  = m_axis_tlast;

  slk_analyzer_top u_analyzer (
      .clk(clk),
      .rst_n(analyzer_rst_n),
      .s_axis_tvalid(analyzer_tvalid),
      .s_axis_tready(analyzer_tready),
      .s_axis_tdata(analyzer_tdata),
      .s_axis_tlast(analyzer_tlast),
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
      .irq(analyzer_irq)
  );

  // Filter side as in the filter testbench, with the sink as the readout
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
      .error_responses(),
      .abandoned_count(),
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
  ) u_readout (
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
      .sync_start(),
      .ready_percent(),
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

  // Log the analyzer's beats and irq under names of their own, because the filter's loggers
  // already write beats_log.txt and irq.txt into the same folder
  int    analyzer_beat_file;
  int    analyzer_irq_file;
  string out_dir;
  logic  analyzer_irq_level;

  initial begin
    analyzer_beats = 0;
    analyzer_irq_changes = 0;
    analyzer_log_errors = 0;
    analyzer_irq_level = 1'b0;
    if (!$value$plusargs("out=%s", out_dir) && !$value$plusargs("case=%s", out_dir)) out_dir = ".";
    analyzer_beat_file = $fopen({out_dir, "/analyzer_beats.txt"}, "w");
    analyzer_irq_file  = $fopen({out_dir, "/analyzer_irq.txt"}, "w");
    if (analyzer_beat_file == 0 || analyzer_irq_file == 0) begin
      $display("ERROR cannot write the analyzer's logs in %s", out_dir);
      analyzer_log_errors++;
    end
  end

  always @(posedge clk) begin
    if (analyzer_rst_n) begin
      if ($isunknown(analyzer_tvalid) || $isunknown(analyzer_tready) || $isunknown(analyzer_irq)) begin
        analyzer_log_errors <= analyzer_log_errors + 1;
        $display("ERROR t=%0d analyzer: unknown tvalid, tready or irq", analyzer_clock_index);
      end
      if (analyzer_tvalid && analyzer_tready) begin
        analyzer_beats <= analyzer_beats + 1;
        if (analyzer_beat_file != 0)
          $fdisplay(analyzer_beat_file, "%0d %0d %032h", analyzer_clock_index, analyzer_tlast, analyzer_tdata);
      end
      if (analyzer_irq !== analyzer_irq_level) begin
        analyzer_irq_level   <= analyzer_irq;
        analyzer_irq_changes <= analyzer_irq_changes + 1;
        if (analyzer_irq_file != 0) $fdisplay(analyzer_irq_file, "%0d %0d", analyzer_clock_index, analyzer_irq);
      end
    end else if (analyzer_irq !== 1'b0) begin
      analyzer_log_errors <= analyzer_log_errors + 1;
      $display("ERROR t=%0d analyzer: irq %b while rst_n is low", analyzer_clock_index, analyzer_irq);
    end
  end

  function automatic int input_errors_all();
    return sequencer_errors + source_file_errors + analyzer_sequencer_errors;
  endfunction

  function automatic int total_errors();
    return input_errors_all() + source_errors + apb_errors + input_errors + output_errors + irq_errors +
        analyzer_apb_errors + analyzer_log_errors;
  endfunction

  // Close the logs and give the verdict
  task automatic finish_run(input string reason);
    int unreached;
    verdict_given = 1'b1;
    u_apb_master.close_log();
    u_input_logger.close_log();
    u_irq_logger.close_log();
    u_readout.close_logs();
    u_analyzer_apb_master.close_log();
    if (analyzer_beat_file != 0) $fclose(analyzer_beat_file);
    if (analyzer_irq_file != 0) $fclose(analyzer_irq_file);
    analyzer_beat_file = 0;
    analyzer_irq_file = 0;
    unreached = reason.len() == 0 ? u_source.unreached_beats() : 0;
    $display("[tb] %0d clocks, %0d input beats (%0d clocks held by tready), %0d output beats, %0d readout stalls",
             clock_total, input_beats, source_stalls, output_beats, output_stalls);
    $display("[tb] filter: %0d irq changes, %0d reads, %0d writes, worst wait states %0d", irq_changes, read_count,
             write_count, worst_waits);
    $display("[tb] analyzer: %0d beats, %0d irq changes, %0d reads, %0d writes", analyzer_beats, analyzer_irq_changes,
             analyzer_reads, analyzer_writes);
    $display("[tb] analyzer wait states: %0d register accesses, worst %0d; %0d window accesses, worst %0d",
             register_accesses, worst_register_waits, window_accesses, worst_window_waits);
    if (unreached != 0) $display("ERROR %0d beats lie in reset segments the run never reached", unreached);
    if (reason.len() != 0 || total_errors() != 0 || unreached != 0) begin
      if (reason.len() != 0) $display("FAIL slk_tb_filter_system: %0d errors, %s", total_errors(), reason);
      else $display("FAIL slk_tb_filter_system: %0d errors", total_errors());
      $fatal(1, "testbench failed");
    end
    $display("PASS slk_tb_filter_system");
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
      $display("[tb] clock %0d: t=%0d, %0d input beats, %0d output beats, %0d analyzer beats", clock_total,
               clock_index, input_beats, output_beats, analyzer_beats);
    end
    if (clock_total >= max_clocks) finish_run("cycle limit reached");
    if (total_errors() >= ERROR_LIMIT) finish_run("error limit reached");
    if (input_errors_all() != 0) finish_run("bad input files");

    // Stop once both command files have ended, the source is empty and the output is quiet
    output_quiet <= m_axis_tvalid === 1'b1 ? 0 : output_quiet + 1;
    if (ended && analyzer_ended && source_idle && apb_idle && analyzer_apb_idle && output_quiet > QUIET_CLOCKS
        && !stopping) begin
      $display("[tb] t=%0d end of both command files and of the stream", clock_index);
      stopping <= 1'b1;
    end
  end

  // Stop between edges, so the loggers have seen the last clock
  always @(negedge clk) begin
    if (stopping) finish_run("");
  end

  // Report a run that the simulator ended at its own error limit
  final begin
    if (!verdict_given) $display("FAIL slk_tb_filter_system: ended by the simulator before the verdict");
  end

endmodule
