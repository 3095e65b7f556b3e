// Reset from unknown state, gate level

`timescale 1ns / 1ps

module slk_gate_reset_tb;

  localparam int unsigned NUM_CHANNELS = 16;
  localparam int unsigned RESET_CLOCKS = 16;
  localparam int unsigned RUN_CLOCKS = 200;

  logic                       clk;
  logic                       rst_n;
  logic [14*NUM_CHANNELS-1:0] adc_data;
  logic [   NUM_CHANNELS-1:0] adc_valid;
  logic [   NUM_CHANNELS-1:0] adc_over_range;
  logic                       sync_in;
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic [               15:0] paddr;
  logic [               31:0] pwdata;
  logic [                3:0] pstrb;
  logic [                2:0] pprot;
  logic [               31:0] prdata;
  logic                       pready;
  logic                       pslverr;
  logic                       m_axis_tvalid;
  logic                       m_axis_tready;
  logic [              127:0] m_axis_tdata;
  logic                       m_axis_tlast;

  int                         errors;
  int                         unknown_prdata;

  slk_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .adc_data      (adc_data),
      .adc_valid     (adc_valid),
      .adc_over_range(adc_over_range),
      .sync_in       (sync_in),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast)
  );

  // Run the 2 ns clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Check the control outputs before each rising edge
  task automatic check_outputs(input string phase, input int clock, input logic in_reset);
    logic [3:0] control;
    control = {pready, pslverr, m_axis_tvalid, m_axis_tlast};
    if ($isunknown(control)) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR: %s clock %0d: pready %b pslverr %b m_axis_tvalid %b m_axis_tlast %b",
                 phase, clock, pready, pslverr, m_axis_tvalid, m_axis_tlast);
      end
    end else if (in_reset && (pready || pslverr || m_axis_tvalid)) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR: %s clock %0d: pready %b pslverr %b m_axis_tvalid %b while rst_n is low",
                 phase, clock, pready, pslverr, m_axis_tvalid);
      end
    end
    if ($isunknown(prdata)) begin
      unknown_prdata++;
    end
  endtask

  initial begin
    errors = 0;
    unknown_prdata = 0;

    // Hold the ports idle and the block in reset
    rst_n = 1'b0;
    adc_data = '0;
    adc_valid = '0;
    adc_over_range = '0;
    sync_in = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    m_axis_tready = 1'b1;

    // Show the state before the first edge
    #0.5;
    $display(
        "progress: before the first edge pready %b pslverr %b m_axis_tvalid %b m_axis_tlast %b",
        pready, pslverr, m_axis_tvalid, m_axis_tlast);

    // Check the last clocks of reset
    for (int clock = 0; clock < RESET_CLOCKS; clock++) begin
      @(negedge clk);
      if (clock >= RESET_CLOCKS / 2) begin
        check_outputs("reset", clock, 1'b1);
      end
    end
    $display("progress: %0d clocks in reset, %0d errors", RESET_CLOCKS, errors);

    // Release reset and check every clock after it
    @(negedge clk);
    rst_n = 1'b1;
    for (int clock = 0; clock < RUN_CLOCKS; clock++) begin
      @(negedge clk);
      check_outputs("run", clock, 1'b0);
    end
    $display("progress: %0d clocks after reset, %0d errors, prdata unknown in %0d clocks",
             RUN_CLOCKS, errors, unknown_prdata);

    if (errors == 0) begin
      $display("PASS slk_gate_reset_tb: control outputs known through and after reset");
    end else begin
      $error("FAIL slk_gate_reset_tb: %0d clocks with unknown or wrong control outputs", errors);
    end
    $finish;
  end

endmodule
