// Gain tracker checker

module slk_gain_tracker_checker
  import slk_gain_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = GAIN_CHANNELS
) (
    input logic                                                         clk,
    input logic                                                         rst_n,
    input logic                  [    GAIN_CHANNELS-1:0]                tracking,
    input logic                  [     BATCH_LOG2_W-1:0]                batch_log2,
    input logic                  [       DEADBAND_W-1:0]                deadband,
    input logic                  [      RUN_LIMIT_W-1:0]                run_limit,
    input logic                  [        TIMEOUT_W-1:0]                timeout,
    input logic                                                         hit_valid,
    input logic                  [   GAIN_CHANNEL_W-1:0]                hit_channel,
    input slk_gain_side_e                                               hit_side,
    input logic                                                         update_valid,
    input logic                  [   GAIN_CHANNEL_W-1:0]                update_channel,
    input slk_gain_imbalance_t                                          update_imbalance,
    input logic                                                         settle_skip,
    input logic                                                         out_of_window,
    input logic                                                         windowed,
    input logic                                                         batch,
    input logic                                                         lost_peak,
    input logic                  [TIMEOUTS_INCREMENT_W-1:0]             timeouts,
    input slk_gain_track_state_t [    GAIN_CHANNELS-1:0]                state,
    input slk_gain_counts_t      [    GAIN_CHANNELS-1:0]                last,
    input slk_gain_counts_t      [    GAIN_CHANNELS-1:0]                counts,
    input logic                  [    GAIN_CHANNELS-1:0][CHANNEL_BATCHES_W-1:0] batches
);

  localparam int unsigned STROBE_DELAY = L_COUNT - 1 - L_HIT;
  localparam int unsigned WIDE_W = 32;

  typedef logic signed [WIDE_W-1:0] wide_t;

  // Live tracking and settings, delayed
  logic                [L_COUNT-1:0][GAIN_CHANNELS-1:0] tracking_delay_q;
  logic                [L_COUNT-1:0][ BATCH_LOG2_W-1:0] batch_log2_delay_q;
  logic                [L_COUNT-1:0][    TIMEOUT_W-1:0] timeout_delay_q;
  logic                [L_COUNT-1:0][  RUN_LIMIT_W-1:0] run_limit_delay_q;
  logic                [L_COUNT-1:0][   DEADBAND_W-1:0] deadband_delay_q;
  wide_t                                                deadband_then;

  // Hits, delayed to their strobes
  logic                [STROBE_DELAY-1:0]                     hit_delay_q;
  logic                [STROBE_DELAY-1:0][GAIN_CHANNEL_W-1:0] channel_delay_q;
  slk_gain_side_e      [STROBE_DELAY-1:0]                     side_delay_q;
  logic                [GAIN_CHANNEL_W-1:0]                   batch_channel_q;
  logic                                                       batch_q;

  // Expected update of a finished batch
  logic                [GAIN_CHANNEL_W-1:0]                   batch_channel;
  wide_t                                                      batch_imbalance;
  wide_t                                                      batch_magnitude;
  wide_t                                                      update_magnitude;
  logic                                                       acting_batch;
  logic                                                       kept_tracking;
  logic                                                       update_expected;
  logic                                                       finished_left;
  logic                                                       finished_right;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking_delay_q <= '0;
      hit_delay_q <= '0;
      batch_q <= 1'b0;
    end else begin
      batch_q <= batch;
      tracking_delay_q <= {tracking_delay_q[L_COUNT-2:0], tracking};
      hit_delay_q <= {hit_delay_q[STROBE_DELAY-2:0], hit_valid};
    end
  end

  always_ff @(posedge clk) begin
    batch_log2_delay_q <= {batch_log2_delay_q[L_COUNT-2:0], batch_log2};
    timeout_delay_q <= {timeout_delay_q[L_COUNT-2:0], timeout};
    run_limit_delay_q <= {run_limit_delay_q[L_COUNT-2:0], run_limit};
    deadband_delay_q <= {deadband_delay_q[L_COUNT-2:0], deadband};
    channel_delay_q <= {channel_delay_q[STROBE_DELAY-2:0], hit_channel};
    side_delay_q <= {side_delay_q[STROBE_DELAY-2:0], hit_side};
    batch_channel_q <= batch_channel;
  end

  // Judge a finished batch from the counts before its last record
  always_comb begin
    batch_channel = channel_delay_q[STROBE_DELAY-1];
    deadband_then = wide_t'(deadband_delay_q[L_COUNT-2]);
    finished_left = side_delay_q[STROBE_DELAY-1] == SIDE_LEFT;
    finished_right = side_delay_q[STROBE_DELAY-1] == SIDE_RIGHT;
    batch_imbalance = wide_t'(counts[batch_channel].right) + wide_t'(finished_right)
        - wide_t'(counts[batch_channel].left) - wide_t'(finished_left);
    batch_magnitude = batch_imbalance < 0 ? -batch_imbalance : batch_imbalance;
    update_magnitude = update_imbalance < 0 ? -wide_t'(update_imbalance) : wide_t'(update_imbalance);
    acting_batch = batch && !state[batch_channel].guard && batch_magnitude > deadband_then;
    kept_tracking = tracking[batch_channel];
    for (int unsigned stage = 0; stage < L_TRACK - 1; stage++) begin
      kept_tracking &= tracking_delay_q[stage][batch_channel];
    end
    update_expected = acting_batch && !lost_peak && kept_tracking;
  end

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled, and an attempt that
  // looks back needs the clocks it reads out of reset.

  // Record events
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && hit_valid |=> !hit_valid)
  else $error("tracker: hits in consecutive clocks");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && hit_valid |-> tracking_delay_q[L_HIT-1][hit_channel])
  else $error("tracker: hit for channel %0d, which did not track at its record time", hit_channel);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && hit_valid |-> 32'(hit_channel) < NUM_CHANNELS)
  else $error("tracker: hit for channel %0d above the channels built", hit_channel);

  // Every hit counted exactly once
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && hit_valid |-> ##(STROBE_DELAY) $onehot({settle_skip, out_of_window, windowed}))
  else $error("tracker: a hit without exactly one of skip, out of window and windowed");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (settle_skip || out_of_window || windowed) |-> hit_delay_q[STROBE_DELAY-1])
  else $error("tracker: record strobe without a hit");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> $onehot0({settle_skip, out_of_window, windowed}))
  else $error("tracker: more than one record strobe in one clock");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && out_of_window |-> side_delay_q[STROBE_DELAY-1] == SIDE_OUT)
  else $error("tracker: out of window strobe for a record in a window");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && windowed |-> side_delay_q[STROBE_DELAY-1] != SIDE_OUT)
  else $error("tracker: windowed strobe for a record outside both windows");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && settle_skip |-> state[batch_channel].settling)
  else $error("tracker: skipped a record of channel %0d, which was not settling", batch_channel);

  // Batch ends
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && batch |-> windowed)
  else $error("tracker: batch end without a windowed record");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && batch |-> 32'(counts[batch_channel].left) + 32'(counts[batch_channel].right) + 1
      == 32'd1 << batch_log2_delay_q[L_COUNT-2])
  else $error("tracker: batch of channel %0d ended before L + R reached 2^B", batch_channel);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && batch |=> 32'(last[batch_channel_q].left) + 32'(last[batch_channel_q].right)
      == 32'd1 << batch_log2_delay_q[L_COUNT-1])
  else $error("tracker: LAST of channel %0d does not hold 2^B records", batch_channel_q);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && lost_peak |-> acting_batch)
  else $error("tracker: run guard fired without an acting batch");

  // Updates
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> update_valid == update_expected)
  else $error("tracker: update is %0d where the finished batch asks for %0d", update_valid, update_expected);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && update_valid |-> batch && update_channel == batch_channel)
  else $error("tracker: update of channel %0d without its batch end", update_channel);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && update_valid |-> update_magnitude > deadband_then)
  else $error("tracker: update with |e| = %0d inside the deadband", update_magnitude);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && update_valid |-> wide_t'(update_imbalance) == batch_imbalance)
  else $error("tracker: update imbalance %0d where the batch has %0d", update_imbalance, batch_imbalance);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && update_valid |-> tracking[update_channel])
  else $error("tracker: update of channel %0d, which does not track", update_channel);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> 32'(timeouts) <= NUM_CHANNELS)
  else $error("tracker: %0d timeouts in one clock", timeouts);

  // Channel state
  for (genvar channel = 0; channel < GAIN_CHANNELS; channel++) begin : g_channel
    if (channel < NUM_CHANNELS) begin : g_used
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n |-> 32'(counts[channel].left) + 32'(counts[channel].right)
          < 32'd1 << batch_log2_delay_q[L_COUNT-1])
      else $error("tracker: counts of channel %0d reach 2^B", channel);

      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && timeout_delay_q[L_COUNT-1] != '0
          |-> state[channel].ticks < timeout_delay_q[L_COUNT-1])
      else $error("tracker: TICKS of channel %0d reached TIMEOUT", channel);

      // Count from 0 in clock 0, whatever the clock before held
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n |-> batches[channel] == ($past(rst_n) ? $past(batches[channel]) : '0)
          + 32'(batch_q && batch_channel_q == GAIN_CHANNEL_W'(channel)))
      else $error("tracker: BATCHES of channel %0d does not count its batch ends", channel);

      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && state[channel].guard |-> state[channel].no_peak)
      else $error("tracker: GUARD without NO_PEAK on channel %0d", channel);

      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n |-> state[channel].tracking == tracking_delay_q[L_COUNT-1][channel])
      else $error("tracker: TRACKING of channel %0d is not the tracking of L_COUNT clocks back", channel);

      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && !state[channel].tracking |-> counts[channel] == '0 && state[channel].ticks == '0)
      else $error("tracker: channel %0d keeps counts or ticks while not tracking", channel);

      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && state[channel].tracking && run_limit_delay_q[L_COUNT-1] != '0
          |-> state[channel].run <= run_limit_delay_q[L_COUNT-1])
      else $error("tracker: RUN of channel %0d above RUN_LIMIT", channel);
    end else begin : g_unused
      assert property (@(posedge clk)
          state[channel] == '0 && last[channel] == '0 && counts[channel] == '0 && batches[channel] == '0)
      else $error("tracker: channel %0d above the channels built has state", channel);
    end
  end

endmodule

bind slk_gain_tracker slk_gain_tracker_checker #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .tracking(settings.tracking),
    .batch_log2(settings.global_settings.batch_log2),
    .deadband(settings.global_settings.deadband),
    .run_limit(settings.global_settings.run_limit),
    .timeout(settings.global_settings.timeout),
    .hit_valid(hit.valid),
    .hit_channel(hit.channel),
    .hit_side(hit.side),
    .update_valid(update.valid),
    .update_channel(update.channel),
    .update_imbalance(update.imbalance),
    .settle_skip(count.settle_skip),
    .out_of_window(count.out_of_window),
    .windowed(count.windowed),
    .batch(count.batch),
    .lost_peak(count.lost_peak),
    .timeouts(count.timeouts),
    .state(status.state),
    .last(status.last),
    .counts(status.counts),
    .batches(status.batches)
);
