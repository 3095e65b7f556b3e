// Gain engine registers checker

module slk_gain_registers_checker
  import slk_gain_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   psel,
    input logic                                   penable,
    input logic                                   pwrite,
    input logic                                   pready,
    input logic                                   pslverr,
    input logic              [              31:0] prdata,
    input logic                                   irq,
    input logic                                   enable,
    input logic              [ GAIN_CHANNELS-1:0] track,
    input logic              [ GAIN_CHANNELS-1:0] tracking,
    input logic              [               3:0] irq_mask,
    input logic              [               3:0] sticky,
    input slk_gain_global_t                       global_settings,
    input slk_gain_channel_t [ GAIN_CHANNELS-1:0] channel_settings,
    input logic                                   code_write,
    input logic              [GAIN_CHANNEL_W-1:0] code_channel,
    input logic              [        CODE_W-1:0] code_value
);

  localparam int unsigned COUNT_W = 3;
  localparam int unsigned SETTING_W = $bits(
      slk_gain_global_t
  ) + GAIN_CHANNELS * $bits(
      slk_gain_channel_t
  ) + 1 + GAIN_CHANNELS + 4;

  logic                 past_valid_q;
  logic [  COUNT_W-1:0] access_count_q;
  logic                 limits_ordered;
  logic                 code_inside;
  logic [SETTING_W-1:0] setting_bits;

  // Count the clocks of the access phase
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_valid_q   <= 1'b0;
      access_count_q <= '0;
    end else begin
      past_valid_q <= 1'b1;
      if (!(psel && penable) || pready) begin
        access_count_q <= '0;
      end else begin
        access_count_q <= access_count_q + COUNT_W'(1);
      end
    end
  end

  // Check every channel's limits
  always_comb begin
    limits_ordered = 1'b1;
    for (int channel = 0; channel < GAIN_CHANNELS; channel++) begin
      if (channel_settings[channel].code_min > channel_settings[channel].code_max) begin
        limits_ordered = 1'b0;
      end
    end
  end

  // Gather everything a write can set
  assign setting_bits = {global_settings, channel_settings, enable, track, irq_mask};

  assign code_inside = code_value >= channel_settings[code_channel].code_min
      && code_value <= channel_settings[code_channel].code_max;

  // APB protocol
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr && prdata == '0 && !irq)
  else $error("gain registers: APB outputs or irq not low in reset");

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled, and an attempt that
  // looks back needs the clocks it reads out of reset.

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pready |-> psel && penable)
  else $error("gain registers: pready outside an access phase");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && psel && penable |-> pready == (access_count_q == COUNT_W'(GAIN_WAIT_STATES)))
  else $error("gain registers: pready not in the third access clock");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pslverr |-> pready && prdata == '0)
  else $error("gain registers: pslverr without pready or with data");

  // Refused writes
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pready && pslverr && pwrite |=> $stable(
      setting_bits
  ))
  else $error("gain registers: refused write changed a setting");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && past_valid_q && $changed(
      global_settings
  ) |-> !$past(
      enable
  ))
  else $error("gain registers: global setting changed while enabled");

  // Settings seen by the engine
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> tracking == (track & {GAIN_CHANNELS{enable}}))
  else $error("gain registers: tracking is not TRACK and ENABLE");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> limits_ordered)
  else $error("gain registers: CODE_MIN above CODE_MAX");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> global_settings.batch_log2 >= BATCH_LOG2_W'(BATCH_LOG2_MIN))
  else $error("gain registers: BATCH_LOG2 below its range");

  // Host code loads
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && code_write |-> pready && pwrite && !pslverr)
  else $error("gain registers: code write without an accepted write");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && code_write |-> !track[code_channel])
  else $error("gain registers: code write to channel %0d while tracked", code_channel);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && code_write |-> code_inside)
  else $error("gain registers: code 0x%04h written outside the limits", code_value);

  // Interrupt
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && past_valid_q |-> irq == $past(
      (sticky & irq_mask) != '0
  ))
  else $error("gain registers: irq does not follow the masked sticky bits");

endmodule

bind slk_gain_registers slk_gain_registers_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pready(pready),
    .pslverr(pslverr),
    .prdata(prdata),
    .irq(irq),
    .enable(enable_q),
    .track(track_q),
    .tracking(settings.tracking),
    .irq_mask(irq_mask_q),
    .sticky(sticky_q),
    .global_settings(settings.global_settings),
    .channel_settings(settings.channel_settings),
    .code_write(settings.code_write),
    .code_channel(settings.code_channel),
    .code_value(settings.code_value)
);
