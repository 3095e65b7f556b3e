// Gain engine reset from unknown state, gate level

`timescale 1ns / 1ps

module slk_gate_gain_reset_tb;

  localparam int unsigned CHANNELS = 16;
  localparam int unsigned RESET_CLOCKS = 16;
  localparam int unsigned RUN_CLOCKS = 200;
  localparam logic [15:0] CODE_RESET = 16'h8000;

  logic                     clk;
  logic                     rst_n;
  logic                     s_axis_tvalid;
  logic                     s_axis_tready;
  logic [            127:0] s_axis_tdata;
  logic                     s_axis_tlast;
  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic [             15:0] paddr;
  logic [             31:0] pwdata;
  logic [              3:0] pstrb;
  logic [              2:0] pprot;
  logic [             31:0] prdata;
  logic                     pready;
  logic                     pslverr;
  logic                     irq;
  logic [CHANNELS*16-1:0]   gain_code;
  logic [     CHANNELS-1:0] gain_strobe;

  int                       errors;
  int                       unknown_prdata;

  slk_gain_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq),
      .gain_code    (gain_code),
      .gain_strobe  (gain_strobe)
  );

  // Run the 2 ns clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Report one clock with a wrong or unknown control output
  task automatic report(input string phase, input int clock, input string reason);
    errors++;
    if (errors <= 10) begin
      $display("ERROR: %s clock %0d: %s: s_axis_tready %b pready %b pslverr %b irq %b strobe %h",
               phase, clock, reason, s_axis_tready, pready, pslverr, irq, gain_strobe);
    end
  endtask

  // Check the control outputs and codes before each rising edge
  task automatic check_outputs(input string phase, input int clock, input logic in_reset);
    logic [3:0] control;
    logic       codes_reset;
    control = {s_axis_tready, pready, pslverr, irq};
    codes_reset = 1'b1;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (gain_code[16*channel+:16] !== CODE_RESET) codes_reset = 1'b0;
    end
    if ($isunknown(control) || $isunknown(gain_strobe) || $isunknown(gain_code)) begin
      report(phase, clock, "unknown");
    end else if (!codes_reset) begin
      report(phase, clock, "a code is not the reset code");
    end else if (in_reset && (control != '0 || gain_strobe != '0)) begin
      report(phase, clock, "high while rst_n is low");
    end else if (!in_reset && !s_axis_tready) begin
      report(phase, clock, "not ready out of reset");
    end else if (!in_reset && (pready || pslverr || irq)) begin
      report(phase, clock, "high with the bus idle and nothing enabled");
    end else if (!in_reset && clock == 0 && gain_strobe != '1) begin
      report(phase, clock, "not every strobe high in the first clock after reset");
    end else if (!in_reset && clock != 0 && gain_strobe != '0) begin
      report(phase, clock, "a strobe with nothing enabled");
    end
    if ($isunknown(prdata)) begin
      unknown_prdata++;
    end
  endtask

  initial begin
    errors = 0;
    unknown_prdata = 0;

    // Hold the ports idle and the engine in reset
    rst_n = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tlast = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;

    // Show the state before the first edge
    #0.5;
    $display("progress: before the first edge s_axis_tready %b pready %b pslverr %b irq %b",
             s_axis_tready, pready, pslverr, irq);

    // Check the last clocks of reset
    for (int clock = 0; clock < RESET_CLOCKS; clock++) begin
      @(negedge clk);
      if (clock >= RESET_CLOCKS / 2) begin
        check_outputs("reset", clock, 1'b1);
      end
    end
    $display("progress: %0d clocks in reset, %0d errors", RESET_CLOCKS, errors);

    // Release reset just after an edge, so clock 0 is the next whole clock
    @(posedge clk);
    rst_n <= 1'b1;
    for (int clock = 0; clock < RUN_CLOCKS; clock++) begin
      @(negedge clk);
      check_outputs("run", clock, 1'b0);
    end
    $display("progress: %0d clocks after reset, %0d errors, prdata unknown in %0d clocks",
             RUN_CLOCKS, errors, unknown_prdata);

    if (errors == 0) begin
      $display("PASS slk_gate_gain_reset_tb: outputs known through and after reset");
    end else begin
      $error("FAIL slk_gate_gain_reset_tb: %0d clocks with unknown or wrong outputs", errors);
    end
    $finish;
  end

endmodule
