// Gain engine testbench

module slk_tb_gain_top;

  localparam int unsigned CHANNELS = 16;
  localparam int unsigned CODE_W = 16;
  localparam logic [CODE_W-1:0] CODE_RESET = 16'h8000;
  localparam int unsigned PROGRESS_CLOCKS = 100000;
  localparam int unsigned ERROR_LIMIT = 100;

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
  logic [  CHANNELS*CODE_W-1:0] gain_code;
  logic [         CHANNELS-1:0] gain_strobe;

  // Results of the bench and the code logger
  logic [                 63:0] clock_index;
  logic [                 63:0] clock_total;
  logic                         finished;
  int                           code_errors;
  int                           logged_beats;
  int                           irq_changes;
  int                           strobe_clocks;
  int                           strobe_count;
  int                           read_count;
  int                           write_count;
  int                           error_responses;
  int                           worst_waits;
  int                           abandoned_count;
  logic                         stopping;
  bit                           verdict_given = 1'b0;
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

  // Every address has the same wait states, so the bench has no window
  slk_tb_companion_bench #(
      .LOG_NAME ("gain_apb.txt"),
      .SEED_MASK(32'h5A17_C0DE)
  ) u_bench (
      .clk(clk),
      .rst_n(rst_n),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .tdata(s_axis_tdata),
      .tlast(s_axis_tlast),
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
      .clock_index(clock_index),
      .clock_total(clock_total),
      .finished(finished),
      .logged_beats(logged_beats),
      .irq_changes(irq_changes),
      .read_count(read_count),
      .write_count(write_count),
      .error_responses(error_responses),
      .abandoned_count(abandoned_count),
      .register_accesses(),
      .window_accesses(),
      .worst_register_waits(worst_waits),
      .worst_window_waits()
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
    return u_bench.total_errors() + code_errors;
  endfunction

  // Close the logs and give the verdict
  task automatic finish_run(input string reason);
    int unreached;
    verdict_given = 1'b1;
    u_bench.close_logs();
    u_code_logger.close_log();
    unreached = reason.len() == 0 ? u_bench.unreached_beats() : 0;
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
    if (total_errors() >= ERROR_LIMIT) finish_run("error limit reached");
    if (u_bench.input_errors() != 0) finish_run("bad input files");

    // Stop once every command has run and the source is empty
    if (finished && !stopping) begin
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
    if (!verdict_given) $display("FAIL slk_tb_gain_top: ended by the simulator before the verdict");
  end

endmodule
