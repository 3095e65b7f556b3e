// Filter wrapper around the written-out netlist for the Icarus runs

module slk_filter_top #(
    parameter int unsigned CHANNEL_COUNT_W = 32
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         s_axis_tvalid,
    output logic         s_axis_tready,
    input  logic [127:0] s_axis_tdata,
    input  logic         s_axis_tlast,
    output logic         m_axis_tvalid,
    input  logic         m_axis_tready,
    output logic [127:0] m_axis_tdata,
    output logic         m_axis_tlast,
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
    output logic         irq
);

  // The netlist is written out with the delivered count width only
  initial begin
    if (CHANNEL_COUNT_W != 32) $fatal(1, "the netlist has 32-bit channel counts, not %0d", CHANNEL_COUNT_W);
  end

  slk_filter_top_netlist u_netlist (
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

endmodule
