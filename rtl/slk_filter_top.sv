// Cross-talk and veto filter top level

module slk_filter_top
  import slk_filter_pkg::*;
#(
    parameter int unsigned CHANNEL_COUNT_W = FILTER_CHANNEL_COUNT_W
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     s_axis_tvalid,
    output logic                     s_axis_tready,
    input  logic [FILTER_BEAT_W-1:0] s_axis_tdata,
    input  logic                     s_axis_tlast,
    output logic                     m_axis_tvalid,
    input  logic                     m_axis_tready,
    output logic [FILTER_BEAT_W-1:0] m_axis_tdata,
    output logic                     m_axis_tlast,
    input  logic                     psel,
    input  logic                     penable,
    input  logic                     pwrite,
    input  logic [             15:0] paddr,
    input  logic [             31:0] pwdata,
    input  logic [              3:0] pstrb,
    input  logic [              2:0] pprot,
    output logic [             31:0] prdata,
    output logic                     pready,
    output logic                     pslverr,
    output logic                     irq
);

  // Unit connections
  slk_filter_config_if settings ();
  slk_filter_record_if records ();
  slk_filter_verdict_if verdicts ();
  slk_filter_credit_if credit ();
  slk_filter_count_if count ();
  slk_filter_status_if status ();

  // Record input
  slk_filter_input u_input (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .settings(settings.input_unit),
      .records(records.source),
      .credit(credit.input_unit),
      .count(count.input_unit),
      .status(status.input_unit)
  );

  // Rules
  slk_filter_judge u_judge (
      .clk(clk),
      .rst_n(rst_n),
      .settings(settings.judge),
      .records(records.sink),
      .verdicts(verdicts.judge),
      .count(count.judge),
      .status(status.judge)
  );

  // Record FIFO and output
  slk_filter_output u_output (
      .clk(clk),
      .rst_n(rst_n),
      .verdicts(verdicts.output_unit),
      .credit(credit.output_unit),
      .count(count.output_unit),
      .status(status.output_unit),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast)
  );

  // Registers
  slk_filter_registers #(
      .CHANNEL_COUNT_W(CHANNEL_COUNT_W)
  ) u_registers (
      .clk(clk),
      .rst_n(rst_n),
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
      .settings(settings.registers),
      .count(count.registers),
      .status(status.registers)
  );

endmodule
