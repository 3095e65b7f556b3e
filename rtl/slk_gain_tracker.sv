// Gain tracker

module slk_gain_tracker
  import slk_gain_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = GAIN_CHANNELS
) (
    input logic                      clk,
    input logic                      rst_n,
          slk_gain_config_if.tracker settings,
          slk_gain_hit_if.sink       hit,
          slk_gain_update_if.source  update,
          slk_gain_count_if.tracker  count,
          slk_gain_status_if.tracker status
);

  // Clocks from a record time to the clock that applies its events
  localparam int unsigned EVENT_DELAY = L_HIT + 1;
  localparam logic [TICK_LOG2-1:0] TICK_LAST = '1;

  typedef logic signed [IMBALANCE_W:0] lock_bound_t;

  // Events delayed to their record time
  logic                  [        TICK_LOG2-1:0]                        tick_count_q;
  logic                  [      EVENT_DELAY-1:0]                        tick_delay_q;
  logic                  [      EVENT_DELAY-1:0][GAIN_CHANNELS-1:0]     tracking_delay_q;
  logic                  [    EVENT_DELAY-2:0]                          code_write_delay_q;
  logic                  [    EVENT_DELAY-2:0][GAIN_CHANNEL_W-1:0]      code_channel_delay_q;
  logic                                                                 hit_valid_q;
  logic                  [   GAIN_CHANNEL_W-1:0]                        hit_channel_q;
  slk_gain_side_e                                                       hit_side_q;
  logic                  [    GAIN_CHANNELS-1:0]                        channel_hit_q;
  slk_gain_side_e        [    GAIN_CHANNELS-1:0]                        channel_side_q;
  logic                  [    GAIN_CHANNELS-1:0]                        tracking_now;
  logic                  [    GAIN_CHANNELS-1:0]                        tracked_since;
  logic                                                                 tick_now;

  // Settings prepared for the channels
  logic                  [     SIDE_COUNT_W-1:0]                        batch_last_q;
  lock_bound_t                                                          lock_left_low_q;
  lock_bound_t                                                          lock_left_high_q;
  lock_bound_t                                                          lock_right_low_q;
  lock_bound_t                                                          lock_right_high_q;
  logic                                                                 run_limit_on_q;
  logic                                                                 run_limit_one_q;
  logic                  [      RUN_LIMIT_W-1:0]                        run_limit_last_q;
  logic                                                                 timeout_on_q;
  logic                  [        TIMEOUT_W-1:0]                        timeout_last_q;
  logic                  [         SETTLE_W-1:0]                        settle_load_q;
  logic                  [         SETTLE_W-1:0]                        settle_late_load_q;
  logic                                                                 settle_on_q;
  logic                                                                 settle_long_q;
  logic                                                                 settle_later_q;

  // Channel results
  logic                  [    GAIN_CHANNELS-1:0]                        channel_code_write_q;
  logic                  [    GAIN_CHANNELS-1:0]                        skip;
  logic                  [    GAIN_CHANNELS-1:0]                        batch_end;
  logic                  [    GAIN_CHANNELS-1:0]                        lost;
  logic                  [    GAIN_CHANNELS-1:0]                        send;
  logic                  [    GAIN_CHANNELS-1:0]                        timeout;
  slk_gain_imbalance_t   [    GAIN_CHANNELS-1:0]                        batch_imbalance;
  slk_gain_track_state_t [    GAIN_CHANNELS-1:0]                        state;
  slk_gain_counts_t      [    GAIN_CHANNELS-1:0]                        counts;
  slk_gain_counts_t      [    GAIN_CHANNELS-1:0]                        last;
  logic                  [    GAIN_CHANNELS-1:0][CHANNEL_BATCHES_W-1:0] batches;

  // Strobes, update and status
  logic                                                                 settle_skip_q;
  logic                                                                 out_of_window_q;
  logic                                                                 windowed_q;
  logic                                                                 batch_q;
  logic                                                                 lost_peak_q;
  logic                  [TIMEOUTS_INCREMENT_W-1:0]                     timeouts_q;
  logic                  [TIMEOUTS_INCREMENT_W-1:0]                     timeout_sum;
  logic                                                                 update_valid_q;
  logic                  [   GAIN_CHANNEL_W-1:0]                        update_channel_q;
  slk_gain_imbalance_t                                                  update_imbalance_q;
  slk_gain_imbalance_t                                                  send_imbalance;

  // Count the tick clocks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_count_q <= '0;
    end else begin
      tick_count_q <= tick_count_q + 1'b1;
    end
  end

  // Delay the live events to the hit of their record time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_delay_q <= '0;
      tracking_delay_q <= '0;
      code_write_delay_q <= '0;
      code_channel_delay_q <= '0;
      hit_valid_q <= 1'b0;
      channel_hit_q <= '0;
      channel_code_write_q <= '0;
    end else begin
      tick_delay_q <= {tick_delay_q[EVENT_DELAY-2:0], tick_count_q == TICK_LAST};
      tracking_delay_q <= {tracking_delay_q[EVENT_DELAY-2:0], settings.tracking};
      code_write_delay_q <= {code_write_delay_q[EVENT_DELAY-3:0], settings.code_write};
      code_channel_delay_q <= {code_channel_delay_q[EVENT_DELAY-3:0], settings.code_channel};
      hit_valid_q <= hit.valid;
      for (int unsigned channel = 0; channel < GAIN_CHANNELS; channel++) begin
        channel_hit_q[channel] <= hit.valid && hit.channel == GAIN_CHANNEL_W'(channel)
            && channel < NUM_CHANNELS;
        channel_code_write_q[channel] <= code_write_delay_q[EVENT_DELAY-2]
            && code_channel_delay_q[EVENT_DELAY-2] == GAIN_CHANNEL_W'(channel) && channel < NUM_CHANNELS;
      end
    end
  end

  always_ff @(posedge clk) begin
    hit_channel_q <= hit.channel;
    hit_side_q <= hit.side;
  end

  // Give each channel its own copy of the side
  // The copies differ, so synthesis keeps them apart and the side drives one channel each.
  always_ff @(posedge clk) begin
    for (int unsigned channel = 0; channel < GAIN_CHANNELS; channel++) begin
      channel_side_q[channel] <= (hit.channel == GAIN_CHANNEL_W'(channel)) ? hit.side : SIDE_OUT;
    end
  end

  always_comb begin
    tick_now = tick_delay_q[EVENT_DELAY-1];
    tracking_now = tracking_delay_q[EVENT_DELAY-1];
    tracked_since = settings.tracking;
    for (int unsigned stage = 0; stage < EVENT_DELAY - 1; stage++) begin
      tracked_since &= tracking_delay_q[stage];
    end
  end

  // Prepare the settings
  // Global settings change only while the engine is disabled, at least three clocks
  // before any record or tick of a tracking channel reaches the channels.
  always_ff @(posedge clk) begin
    batch_last_q <= (SIDE_COUNT_W'(1) << settings.global_settings.batch_log2) - 1'b1;
    lock_left_low_q <= lock_bound_t'(1) - lock_bound_t'(settings.global_settings.deadband);
    lock_left_high_q <= lock_bound_t'(settings.global_settings.deadband) + lock_bound_t'(1);
    lock_right_low_q <= lock_bound_t'(-1) - lock_bound_t'(settings.global_settings.deadband);
    lock_right_high_q <= lock_bound_t'(settings.global_settings.deadband) - lock_bound_t'(1);
    run_limit_on_q <= settings.global_settings.run_limit != '0;
    run_limit_one_q <= settings.global_settings.run_limit == RUN_LIMIT_W'(1);
    run_limit_last_q <= settings.global_settings.run_limit - 1'b1;
    timeout_on_q <= settings.global_settings.timeout != '0;
    timeout_last_q <= settings.global_settings.timeout - 1'b1;
    settle_load_q <= (settings.global_settings.settle > 32'd1) ? settings.global_settings.settle - 32'd1 : '0;
    settle_late_load_q <= (settings.global_settings.settle > 32'd2) ? settings.global_settings.settle - 32'd2 : '0;
    settle_on_q <= settings.global_settings.settle != '0;
    settle_long_q <= settings.global_settings.settle > 32'd1;
    settle_later_q <= settings.global_settings.settle > 32'd2;
  end

  // Run the channels
  for (genvar channel = 0; channel < GAIN_CHANNELS; channel++) begin : g_channel
    if (channel < NUM_CHANNELS) begin : g_used
      slk_gain_tracker_channel u_channel (
          .clk(clk),
          .rst_n(rst_n),
          .tracking(tracking_now[channel]),
          .code_write(channel_code_write_q[channel]),
          .tick(tick_now),
          .hit(channel_hit_q[channel]),
          .side(channel_side_q[channel]),
          .batch_last(batch_last_q),
          .lock_left_low(lock_left_low_q),
          .lock_left_high(lock_left_high_q),
          .lock_right_low(lock_right_low_q),
          .lock_right_high(lock_right_high_q),
          .run_limit_on(run_limit_on_q),
          .run_limit_one(run_limit_one_q),
          .run_limit_last(run_limit_last_q),
          .timeout_on(timeout_on_q),
          .timeout_last(timeout_last_q),
          .settle_load(settle_load_q),
          .settle_late_load(settle_late_load_q),
          .settle_on(settle_on_q),
          .settle_long(settle_long_q),
          .settle_later(settle_later_q),
          .skip(skip[channel]),
          .batch_end(batch_end[channel]),
          .lost(lost[channel]),
          .send(send[channel]),
          .timeout(timeout[channel]),
          .batch_imbalance(batch_imbalance[channel]),
          .state(state[channel]),
          .counts(counts[channel]),
          .last(last[channel]),
          .batches(batches[channel])
      );
    end else begin : g_unused
      assign skip[channel] = 1'b0;
      assign batch_end[channel] = 1'b0;
      assign lost[channel] = 1'b0;
      assign send[channel] = 1'b0;
      assign timeout[channel] = 1'b0;
      assign batch_imbalance[channel] = '0;
      assign state[channel] = '0;
      assign counts[channel] = '0;
      assign last[channel] = '0;
      assign batches[channel] = '0;
    end
  end

  // Gather the strobes and the update
  always_comb begin
    timeout_sum = '0;
    send_imbalance = '0;
    for (int unsigned channel = 0; channel < GAIN_CHANNELS; channel++) begin
      timeout_sum += TIMEOUTS_INCREMENT_W'(timeout[channel]);
      send_imbalance |= channel_hit_q[channel] ? batch_imbalance[channel] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_skip_q <= 1'b0;
      out_of_window_q <= 1'b0;
      windowed_q <= 1'b0;
      batch_q <= 1'b0;
      lost_peak_q <= 1'b0;
      timeouts_q <= '0;
      update_valid_q <= 1'b0;
    end else begin
      settle_skip_q <= skip != '0;
      out_of_window_q <= hit_valid_q && skip == '0 && hit_side_q == SIDE_OUT;
      windowed_q <= hit_valid_q && skip == '0 && hit_side_q != SIDE_OUT;
      batch_q <= batch_end != '0;
      lost_peak_q <= lost != '0;
      timeouts_q <= timeout_sum;
      update_valid_q <= (send & tracked_since) != '0;
    end
  end

  always_ff @(posedge clk) begin
    update_channel_q <= hit_channel_q;
    update_imbalance_q <= send_imbalance;
  end

  assign count.settle_skip = settle_skip_q;
  assign count.out_of_window = out_of_window_q;
  assign count.windowed = windowed_q;
  assign count.batch = batch_q;
  assign count.lost_peak = lost_peak_q;
  assign count.timeouts = timeouts_q;

  // Send the update unless the channel stopped since its batch end
  assign update.valid = update_valid_q && settings.tracking[update_channel_q];
  assign update.channel = update_channel_q;
  assign update.imbalance = update_imbalance_q;

  // Show the channels
  assign status.state = state;
  assign status.last = last;
  assign status.counts = counts;
  assign status.batches = batches;

endmodule
