// Block wrapper around the written-out netlist for the Icarus runs

module slk_top #(
    parameter int unsigned NUM_CHANNELS = 16
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [14*NUM_CHANNELS-1:0] adc_data,
    input  logic [   NUM_CHANNELS-1:0] adc_valid,
    input  logic [   NUM_CHANNELS-1:0] adc_over_range,
    input  logic                       sync_in,
    input  logic                       psel,
    input  logic                       penable,
    input  logic                       pwrite,
    input  logic [               15:0] paddr,
    input  logic [               31:0] pwdata,
    input  logic [                3:0] pstrb,
    input  logic [                2:0] pprot,
    output logic [               31:0] prdata,
    output logic                       pready,
    output logic                       pslverr,
    output logic                       m_axis_tvalid,
    input  logic                       m_axis_tready,
    output logic [              127:0] m_axis_tdata,
    output logic                       m_axis_tlast
);

  // The netlist is written for the delivered channel count only
  initial begin
    if (NUM_CHANNELS != 16) $fatal(1, "the netlist has 16 channels, not %0d", NUM_CHANNELS);
  end

  slk_top_netlist u_netlist (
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

endmodule
