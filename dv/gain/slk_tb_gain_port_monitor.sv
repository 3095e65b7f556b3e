// Assertions and cover points on the gain engine's code and interrupt ports

module slk_tb_gain_port_monitor #(
    parameter int unsigned CHANNELS = 16,
    parameter int unsigned CODE_W = 16,
    parameter logic [CODE_W-1:0] CODE_RESET = 16'h8000
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [CHANNELS*CODE_W-1:0] gain_code,
    input logic [         CHANNELS-1:0] gain_strobe,
    input logic                         irq
);

  localparam logic [CHANNELS*CODE_W-1:0] RESET_CODES = {CHANNELS{CODE_RESET}};

  // Outputs in reset
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> gain_strobe == '0 && !irq)
  else $error("gain: gain_strobe or irq set while rst_n is low");

  reset_codes_in_reset :
  assert property (@(posedge clk) !rst_n |-> gain_code == RESET_CODES)
  else $error("gain: gain_code other than CODE_RESET while rst_n is low");

  // Every channel strobes CODE_RESET in clock 0
  strobe_all_in_clock_zero :
  assert property (@(posedge clk) !rst_n ##1 rst_n |-> gain_strobe == '1 && gain_code == RESET_CODES)
  else $error("gain: clock 0 without every strobe at CODE_RESET");

  known_outputs :
  assert property (@(posedge clk) !$isunknown(gain_strobe) && !$isunknown(gain_code) && !$isunknown(irq))
  else $error("gain: gain_code, gain_strobe or irq unknown");

  // A code moves only with its strobe. The disable condition reads rst_n after the
  // clock edge, which leaves the last clock of a reset live, so every attempt also
  // needs rst_n as sampled, and a look back the clock before out of reset.
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    code_with_strobe :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && $past(rst_n) && !gain_strobe[channel]
        |-> $stable(gain_code[channel*CODE_W+:CODE_W]))
    else $error("gain: channel %0d code changed without its strobe", channel);
  end

  // Cover points
  cover_two_strobes :
  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && $past(rst_n) && $countones(gain_strobe) > 1);
  cover_strobes_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && $past(rst_n) && gain_strobe != '0 ##1 gain_strobe != '0);
  cover_irq_rise :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && $past(rst_n) && $rose(irq));

  // Cover counts for the end of the run
  int   strobes;
  int   multi_strobe_clocks;
  int   back_to_back;
  int   irq_rises;
  logic previous_strobe;
  logic previous_irq;
  logic previous_rst_n;

  initial begin
    strobes = 0;
    multi_strobe_clocks = 0;
    back_to_back = 0;
    irq_rises = 0;
    previous_strobe = 1'b0;
    previous_irq = 1'b0;
    previous_rst_n = 1'b0;
  end

  always @(posedge clk) begin
    previous_rst_n  <= rst_n;
    previous_strobe <= rst_n && previous_rst_n && gain_strobe != '0;
    previous_irq    <= rst_n && irq;
    if (rst_n && previous_rst_n) begin
      if (gain_strobe != '0) strobes <= strobes + $countones(gain_strobe);
      if ($countones(gain_strobe) > 1) multi_strobe_clocks <= multi_strobe_clocks + 1;
      if (gain_strobe != '0 && previous_strobe) back_to_back <= back_to_back + 1;
      if (irq && !previous_irq) irq_rises <= irq_rises + 1;
    end
  end

  final begin
    $display("[tb] cover gain ports: %0d strobes after clock 0, %0d clocks with several, %0d back-to-back",
             strobes, multi_strobe_clocks, back_to_back);
    $display("[tb] cover gain ports: %0d irq rises", irq_rises);
  end

endmodule
