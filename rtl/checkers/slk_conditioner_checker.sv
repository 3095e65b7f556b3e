// Input conditioner checker

module slk_conditioner_checker
  import slk_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     beat_valid,
    input slk_tick_t                beat_tick,
    input logic                     beat_bad,
    input logic                     beat_enabled,
    input logic                     beat_arm_allowed,
    input logic                     activity_valid,
    input slk_tick_t                activity_tick,
    input logic                     tracker_evaluate,
    input logic                     warmup_seed,
    input logic                     in_valid,
    input logic                     in_enable,
    input logic                     drained,
    input slk_tick_t                in_tick,
    input logic                     stuck_window_end,
    input logic      [SAMPLE_W-1:0] stuck_low,
    input logic      [SAMPLE_W-1:0] stuck_high,
    input logic                     over_range,
    input logic                     missing
);

  localparam slk_tick_t BEAT_DELAY = 2;
  localparam int unsigned AWAKE_W = $clog2(L_BUSY + 1);

  // Count clocks since reset, and up to L_BUSY for the look backs
  slk_tick_t               clock_tick_q;
  logic      [AWAKE_W-1:0] awake_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clock_tick_q <= '0;
      awake_q <= '0;
    end else begin
      clock_tick_q <= clock_tick_q + TICK_W'(1);
      if (awake_q != AWAKE_W'(L_BUSY)) begin
        awake_q <= awake_q + 1'b1;
      end
    end
  end

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled, and an attempt that
  // looks back needs the clocks it reads out of reset.

  // Beats in tick order, stopping only for an off channel with nothing in flight
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) && $past(
      in_valid
  ) && !beat_valid |-> $past(
      !in_enable && drained
  ))
  else $error("conditioner: beat stream stopped while the channel is on or busy");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && beat_valid |-> $past(
      rst_n
  ) && $past(
      in_valid
  ))
  else $error("conditioner: beat without an input sample");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) && beat_valid && $past(
      beat_valid
  ) |-> beat_tick == $past(
      beat_tick
  ) + TICK_W'(1))
  else $error("conditioner: beat tick %0d follows %0d", beat_tick, $past(beat_tick));

  // The event processor rebuilds time stamps from a tick that counts clocks since reset
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && beat_valid |-> beat_tick == clock_tick_q - BEAT_DELAY)
  else $error("conditioner: beat tick %0d in clock %0d after reset", beat_tick, clock_tick_q);

  // Activity of each sample exactly L_BUSY clocks after its beat
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && activity_valid |-> awake_q == AWAKE_W'(L_BUSY) && $past(
      beat_valid, L_BUSY
  ) && activity_tick == $past(
      beat_tick, L_BUSY
  ))
  else
    $error(
        "conditioner: activity tick %0d not aligned with beat tick %0d",
        activity_tick,
        $past(
            beat_tick, L_BUSY
        )
    );

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && tracker_evaluate |-> activity_valid)
  else $error("conditioner: evaluated sample without an activity beat");

  // Seeds fall on even samples only
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && warmup_seed |-> !in_tick[0])
  else $error("conditioner: warm-up seed on odd tick %0d", in_tick);

  // Strobes only on enabled, bad samples
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (over_range || missing) |-> beat_enabled && beat_bad && !(over_range && missing))
  else $error("conditioner: bad-sample strobe outside an enabled bad beat");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && beat_arm_allowed |-> beat_enabled)
  else $error("conditioner: arming allowed on a disabled beat");

  // Stuck bits appear only at a window end and never on the top bit
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) && ((stuck_low & ~$past(
      stuck_low
  )) != '0 || (stuck_high & ~$past(
      stuck_high
  )) != '0) |-> $past(
      stuck_window_end
  ))
  else $error("conditioner: stuck bit set outside a window end");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> !stuck_low[SAMPLE_W-1] && !stuck_high[SAMPLE_W-1])
  else $error("conditioner: top bit reported stuck");

endmodule

bind slk_conditioner slk_conditioner_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .beat_valid(beat_valid_q),
    .beat_tick(beat_tick_q),
    .beat_bad(beat_bad_q),
    .beat_enabled(beat_enabled_q),
    .beat_arm_allowed(beat_arm_allowed_q),
    .activity_valid(activity.valid),
    .activity_tick(activity.tick),
    .tracker_evaluate(evaluate_q[L_BUSY]),
    .warmup_seed(warmup_seed),
    .in_valid(in_valid_q),
    .in_enable(in_enable_q),
    .drained(drained),
    .in_tick(in_tick_q),
    .stuck_window_end(u_stuck_monitor.window_end),
    .stuck_low(stuck_low_q),
    .stuck_high(stuck_high_q),
    .over_range(over_range_q),
    .missing(missing_q)
);
