// Gain engine top-level checker

module slk_gain_top_checker
  import slk_gain_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            s_axis_tready,
    input logic [                    31:0] prdata,
    input logic                            pready,
    input logic                            pslverr,
    input logic                            irq,
    input logic [GAIN_CHANNELS*CODE_W-1:0] gain_code,
    input logic [       GAIN_CHANNELS-1:0] gain_strobe
);

  localparam logic [GAIN_CHANNELS*CODE_W-1:0] CODES_RESET = {GAIN_CHANNELS{CODE_RESET}};

  // Mark clock 0
  logic in_reset_q;
  logic first;

  always_ff @(posedge clk) begin
    in_reset_q <= !rst_n;
  end

  always_comb begin
    first = rst_n && in_reset_q;
  end

  // Outputs in reset
  assert property (@(posedge clk) !rst_n |-> gain_strobe == '0)
  else $error("top: gain_strobe %b in reset", gain_strobe);

  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else $error("top: s_axis_tready high in reset");

  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr)
  else $error("top: pready %b, pslverr %b in reset", pready, pslverr);

  assert property (@(posedge clk) !rst_n |-> !irq)
  else $error("top: irq high in reset");

  assert property (@(posedge clk) !rst_n |-> gain_code == CODES_RESET)
  else $error("top: a gain_code is not CODE_RESET in reset");

  // Clock 0
  assert property (@(posedge clk) first |-> gain_strobe == '1)
  else $error("top: gain_strobe %b in clock 0, all ones expected", gain_strobe);

  assert property (@(posedge clk) first |-> gain_code == CODES_RESET)
  else $error("top: a gain_code is not CODE_RESET in clock 0");

  // Outputs out of reset
  assert property (@(posedge clk) rst_n |-> s_axis_tready)
  else $error("top: s_axis_tready low out of reset");

  assert property (@(posedge clk) rst_n |-> !$isunknown(
      {s_axis_tready, prdata, pready, pslverr, irq, gain_code, gain_strobe}
  ))
  else $error("top: an output is unknown out of reset");

endmodule

bind slk_gain_top slk_gain_top_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tready(s_axis_tready),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .gain_code(gain_code),
    .gain_strobe(gain_strobe)
);
