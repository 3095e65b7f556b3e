// Filter reset from unknown state, gate level

`timescale 1ns / 1ps

module slk_gate_filter_reset_tb;

  localparam int unsigned RESET_CLOCKS = 16;
  localparam int unsigned RUN_CLOCKS = 200;

  logic         clk;
  logic         rst_n;
  logic         s_axis_tvalid;
  logic         s_axis_tready;
  logic [127:0] s_axis_tdata;
  logic         s_axis_tlast;
  logic         m_axis_tvalid;
  logic         m_axis_tready;
  logic [127:0] m_axis_tdata;
  logic         m_axis_tlast;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 15:0] paddr;
  logic [ 31:0] pwdata;
  logic [  3:0] pstrb;
  logic [  2:0] pprot;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;
  logic         irq;

  int           errors;
  int           unknown_prdata;

  slk_filter_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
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
      .irq          (irq)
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
      $display(
          "ERROR: %s clock %0d: %s: s_axis_tready %b m_axis_tvalid %b m_axis_tlast %b pready %b pslverr %b irq %b",
          phase, clock, reason, s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr, irq);
    end
  endtask

  // Check the control outputs before each rising edge
  // Ready rises in clock 1 after reset, because it comes from a register.
  task automatic check_outputs(input string phase, input int clock, input logic in_reset);
    logic [5:0] control;
    control = {s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr, irq};
    if ($isunknown(control)) begin
      report(phase, clock, "unknown");
    end else if (in_reset && control != '0) begin
      report(phase, clock, "high while rst_n is low");
    end else if (!in_reset && clock == 0 && s_axis_tready) begin
      report(phase, clock, "s_axis_tready high in clock 0");
    end else if (!in_reset && clock > 0 && !s_axis_tready) begin
      report(phase, clock, "not ready out of reset");
    end else if (!in_reset && (m_axis_tvalid || m_axis_tlast)) begin
      report(phase, clock, "output beat with no record sent in");
    end else if (!in_reset && (pready || pslverr || irq)) begin
      report(phase, clock, "high with the bus idle and nothing enabled");
    end
    if ($isunknown(prdata)) begin
      unknown_prdata++;
    end
  endtask

  initial begin
    errors = 0;
    unknown_prdata = 0;

    // Hold the ports idle and the filter in reset
    rst_n = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tlast = 1'b0;
    m_axis_tready = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;

    // Show the state before the first edge
    #0.5;
    $display(
        "progress: before the first edge s_axis_tready %b m_axis_tvalid %b pready %b pslverr %b irq %b",
        s_axis_tready, m_axis_tvalid, pready, pslverr, irq);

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
      $display("PASS slk_gate_filter_reset_tb: control outputs known through and after reset");
    end else begin
      $error("FAIL slk_gate_filter_reset_tb: %0d clocks with unknown or wrong outputs", errors);
    end
    $finish;
  end

endmodule
