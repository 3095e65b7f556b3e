// Salakot-PSD top-level testbench

module slk_tb_top;

  import slk_pkg::*;

  localparam int unsigned NUM_CHANNELS = 16;
  localparam int unsigned DRAIN_CLOCKS = 2000;
  localparam int unsigned PROGRESS_CLOCKS = 10000;
  localparam int unsigned ERROR_LIMIT = 100;

  // Clock, 2 ns
  logic                                  clk;

  // Design ports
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

  // Sequencer requests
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

  // Results of the models
  int                                    sequencer_errors;
  int                                    lane_errors;
  int                                    apb_errors;
  int                                    sink_errors;
  int                                    line_count;
  int                                    read_count;
  int                                    write_count;
  int                                    record_count;
  longint unsigned                       max_clocks;
  int unsigned                           progress_clocks;
  int unsigned                           drain_clocks;
  bit                                    verdict_given = 1'b0;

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

  function automatic int total_errors();
    return sequencer_errors + lane_errors + apb_errors + sink_errors;
  endfunction

  // Close the logs and give the verdict
  task automatic finish_run(input string reason);
    verdict_given = 1'b1;
    u_apb_master.close_log();
    u_axis_sink.close_log();
    $display("[tb] %0d clocks, %0d stimulus lines, %0d records, %0d reads, %0d writes",
             clock_total, line_count, record_count, read_count, write_count);
    if (reason.len() != 0 || total_errors() != 0) begin
      if (reason.len() != 0) $display("FAIL slk_tb_top: %0d errors, %s", total_errors(), reason);
      else $display("FAIL slk_tb_top: %0d errors", total_errors());
      $fatal(1, "testbench failed");
    end
    $display("PASS slk_tb_top");
    $finish;
  endtask

  initial begin
    drain_clocks = 0;
    if (!$value$plusargs("max_clocks=%d", max_clocks)) max_clocks = 2_000_000;
    if (!$value$plusargs("progress=%d", progress_clocks)) progress_clocks = PROGRESS_CLOCKS;
    $display("[tb] cycle limit %0d", max_clocks);
  end

  // Progress, watchdog and the end of the run
  always @(posedge clk) begin
    if (progress_clocks != 0 && clock_total != 0 && clock_total % 64'(progress_clocks) == 0) begin
      $display("[tb] clock %0d: t=%0d, %0d records, %0d reads", clock_total, clock_index,
               record_count, read_count);
    end
    if (clock_total >= max_clocks) finish_run("cycle limit reached");
    if (total_errors() >= ERROR_LIMIT) finish_run("error limit reached");
    if (total_errors() != 0 && sequencer_errors + lane_errors != 0) finish_run("bad input files");

    // Drain after END until the output has been idle long enough
    drain_clocks <= !ended || m_axis_tvalid !== 1'b0 ? 0 : drain_clocks + 1;
    if (drain_clocks >= DRAIN_CLOCKS) finish_run("");
  end

  // Report a run that the simulator ended at its own error limit
  final begin
    if (!verdict_given) $display("FAIL slk_tb_top: ended by the simulator before the verdict");
  end

endmodule
