// Gain-stabilization engine top level

module slk_gain_top
  import slk_pkg::BEAT_W;
  import slk_gain_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            s_axis_tvalid,
    output logic                            s_axis_tready,
    input  logic [              BEAT_W-1:0] s_axis_tdata,
    input  logic                            s_axis_tlast,
    input  logic                            psel,
    input  logic                            penable,
    input  logic                            pwrite,
    input  logic [                    15:0] paddr,
    input  logic [                    31:0] pwdata,
    input  logic [                     3:0] pstrb,
    input  logic [                     2:0] pprot,
    output logic [                    31:0] prdata,
    output logic                            pready,
    output logic                            pslverr,
    output logic                            irq,
    output logic [GAIN_CHANNELS*CODE_W-1:0] gain_code,
    output logic [       GAIN_CHANNELS-1:0] gain_strobe
);

  // Unit connections
  slk_gain_config_if settings ();
  slk_gain_hit_if hit ();
  slk_gain_update_if update ();
  slk_gain_count_if count ();
  slk_gain_status_if status ();

  // Record input
  slk_gain_input u_input (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .settings(settings.input_unit),
      .hit(hit.source),
      .count(count.input_unit)
  );

  // Batches
  slk_gain_tracker u_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .settings(settings.tracker),
      .hit(hit.sink),
      .update(update.source),
      .count(count.tracker),
      .status(status.tracker)
  );

  // Code accumulators
  slk_gain_loop u_loop (
      .clk(clk),
      .rst_n(rst_n),
      .settings(settings.loop),
      .update(update.sink),
      .count(count.loop),
      .status(status.loop),
      .gain_code(gain_code),
      .gain_strobe(gain_strobe)
  );

  // Registers
  slk_gain_registers u_registers (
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
