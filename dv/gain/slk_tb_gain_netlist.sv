// Gain engine wrapper around the written-out netlist for the Icarus runs

module slk_gain_top (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         s_axis_tvalid,
    output logic         s_axis_tready,
    input  logic [127:0] s_axis_tdata,
    input  logic         s_axis_tlast,
    input  logic         psel,
    input  logic         penable,
    input  logic         pwrite,
    input  logic [ 15:0] paddr,
    input  logic [ 31:0] pwdata,
    input  logic [  3:0] pstrb,
    input  logic [  2:0] pprot,
    output logic [ 31:0] prdata,
    output logic         pready,
    output logic         pslverr,
    output logic         irq,
    output logic [255:0] gain_code,
    output logic [ 15:0] gain_strobe
);

  slk_gain_top_netlist u_netlist (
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

endmodule
