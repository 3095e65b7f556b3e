// Gain tracker channel

module slk_gain_tracker_channel
  import slk_gain_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     tracking,
    input  logic                                     code_write,
    input  logic                                     tick,
    input  logic                                     hit,
    input  slk_gain_side_e                           side,
    input  logic                  [SIDE_COUNT_W-1:0] batch_last,
    input  logic signed           [ IMBALANCE_W:0]   lock_left_low,
    input  logic signed           [ IMBALANCE_W:0]   lock_left_high,
    input  logic signed           [ IMBALANCE_W:0]   lock_right_low,
    input  logic signed           [ IMBALANCE_W:0]   lock_right_high,
    input  logic                                     run_limit_on,
    input  logic                                     run_limit_one,
    input  logic                  [ RUN_LIMIT_W-1:0] run_limit_last,
    input  logic                                     timeout_on,
    input  logic                  [   TIMEOUT_W-1:0] timeout_last,
    input  logic                  [    SETTLE_W-1:0] settle_load,
    input  logic                  [    SETTLE_W-1:0] settle_late_load,
    input  logic                                     settle_on,
    input  logic                                     settle_long,
    input  logic                                     settle_later,
    output logic                                     skip,
    output logic                                     batch_end,
    output logic                                     lost,
    output logic                                     send,
    output logic                                     timeout,
    output slk_gain_imbalance_t                      batch_imbalance,
    output slk_gain_track_state_t                    state,
    output slk_gain_counts_t                         counts,
    output slk_gain_counts_t                         last,
    output logic                  [CHANNEL_BATCHES_W-1:0] batches
);

  localparam logic [RUN_LIMIT_W-1:0] RUN_MAX = '1;

  typedef logic signed [IMBALANCE_W:0] lock_bound_t;

  // Batch under way
  logic                   [     SIDE_COUNT_W-1:0] left_q;
  logic                   [     SIDE_COUNT_W-1:0] right_q;
  logic                   [     SIDE_COUNT_W-1:0] total_q;
  slk_gain_imbalance_t                            imbalance_q;
  logic                   [     SIDE_COUNT_W-1:0] left_next;
  logic                   [     SIDE_COUNT_W-1:0] right_next;
  logic                   [     SIDE_COUNT_W-1:0] total_next;
  slk_gain_imbalance_t                            imbalance_next;

  // Finished batches
  slk_gain_counts_t                               last_q;
  logic                   [CHANNEL_BATCHES_W-1:0] batches_q;
  logic                                           batch_done_q;
  slk_gain_counts_t                               last_next;

  // Run guard, lock and timer
  logic                   [      RUN_LIMIT_W-1:0] run_q;
  logic                                           run_sign_q;
  logic                                           guard_q;
  logic                                           timed_out_q;
  logic                                           locked_q;
  logic                   [        TIMEOUT_W-1:0] ticks_q;
  logic                   [      RUN_LIMIT_W-1:0] run_next;
  logic                                           run_sign_next;
  logic                                           guard_next;
  logic                                           timed_out_next;
  logic                                           locked_next;
  logic                   [        TIMEOUT_W-1:0] ticks_next;

  // Tracking and settle
  logic                                           tracking_q;
  logic                   [         SETTLE_W-1:0] settle_remaining_q;
  logic                                           settling_q;
  logic                                           settling_shown_q;
  logic                                           settle_pending_q;
  logic                                           settle_start;

  // Record and tick decisions
  logic                                           starting;
  logic                                           stopping;
  logic                                           windowed;
  logic                                           to_left;
  logic                                           in_deadband;
  logic                                           positive;
  logic                                           same_sign;
  logic                                           acting;

  // Judge the record and the tick
  // A channel that does not track holds zero counts and ticks, so a start needs no
  // clear of them. Records of one channel are at least two clocks apart and a batch
  // never ends with its first record, so every test reads the stored batch directly.
  always_comb begin
    starting = tracking && !tracking_q;
    stopping = !tracking && tracking_q;
    skip = hit && !code_write && settling_q;
    windowed = hit && !skip && side != SIDE_OUT;
    to_left = side == SIDE_LEFT;
    batch_end = windowed && total_q == batch_last;

    in_deadband = to_left
        ? lock_bound_t'(imbalance_q) >= lock_left_low && lock_bound_t'(imbalance_q) <= lock_left_high
        : lock_bound_t'(imbalance_q) >= lock_right_low && lock_bound_t'(imbalance_q) <= lock_right_high;
    positive = to_left ? imbalance_q > 1 : imbalance_q >= 0;
    same_sign = positive == run_sign_q;
    acting = batch_end && !guard_q && !in_deadband;
    lost = acting && run_limit_on && (same_sign ? run_q == run_limit_last : run_limit_one);
    send = acting && !lost;
    batch_imbalance = to_left ? imbalance_q - 1'b1 : imbalance_q + 1'b1;

    timeout = tick && tracking && !batch_end && timeout_on && ticks_q == timeout_last;
    settle_start = code_write || send;
  end

  // Apply the events of the record time in order
  always_comb begin
    left_next = left_q;
    right_next = right_q;
    total_next = total_q;
    imbalance_next = imbalance_q;
    last_next = last_q;
    run_next = run_q;
    run_sign_next = run_sign_q;
    guard_next = guard_q;
    timed_out_next = timed_out_q;
    locked_next = locked_q;
    ticks_next = ticks_q;

    // Start or stop tracking
    if (stopping) begin
      left_next = '0;
      right_next = '0;
      total_next = '0;
      imbalance_next = '0;
    end
    if (starting) begin
      run_next = '0;
      guard_next = 1'b0;
      timed_out_next = 1'b0;
      locked_next = 1'b0;
    end

    // Count the record on its side
    if (windowed) begin
      total_next = total_q + 1'b1;
      imbalance_next = batch_imbalance;
      if (to_left) begin
        left_next = left_q + 1'b1;
      end else begin
        right_next = right_q + 1'b1;
      end
    end

    // End the batch
    if (batch_end) begin
      last_next.left = left_next;
      last_next.right = right_next;
      left_next = '0;
      right_next = '0;
      total_next = '0;
      imbalance_next = '0;
      ticks_next = '0;
      timed_out_next = 1'b0;
      if (!guard_q && in_deadband) begin
        locked_next = 1'b1;
        run_next = '0;
      end
      if (acting) begin
        locked_next = 1'b0;
        run_sign_next = positive;
        if (!same_sign) begin
          run_next = RUN_LIMIT_W'(1);
        end else if (run_q != RUN_MAX) begin
          run_next = run_q + 1'b1;
        end
      end
      if (lost) begin
        guard_next = 1'b1;
      end
    end

    // Count the tick or time out
    if (!tracking) begin
      ticks_next = '0;
    end else if (timeout) begin
      left_next = '0;
      right_next = '0;
      total_next = '0;
      imbalance_next = '0;
      run_next = '0;
      locked_next = 1'b0;
      timed_out_next = 1'b1;
      ticks_next = '0;
    end else if (tick && !batch_end) begin
      ticks_next = ticks_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_q <= '0;
      right_q <= '0;
      total_q <= '0;
      imbalance_q <= '0;
      last_q <= '0;
      run_q <= '0;
      run_sign_q <= 1'b0;
      guard_q <= 1'b0;
      timed_out_q <= 1'b0;
      locked_q <= 1'b0;
      ticks_q <= '0;
      tracking_q <= 1'b0;
    end else begin
      left_q <= left_next;
      right_q <= right_next;
      total_q <= total_next;
      imbalance_q <= imbalance_next;
      last_q <= last_next;
      run_q <= run_next;
      run_sign_q <= run_sign_next;
      guard_q <= guard_next;
      timed_out_q <= timed_out_next;
      locked_q <= locked_next;
      ticks_q <= ticks_next;
      tracking_q <= tracking;
    end
  end

  // Count the batch one clock later
  // The count is shown straight from this register, so it reaches the status in the
  // same clock as the rest of the shown state.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      batch_done_q <= 1'b0;
      batches_q <= '0;
    end else begin
      batch_done_q <= batch_end;
      batches_q <= batches_q + CHANNEL_BATCHES_W'(batch_done_q);
    end
  end

  // Count the settle down
  // The remaining count is for the next record time, so a code write loads SETTLE - 1.
  // A batch end's start loads SETTLE - 2 one clock later, which keeps the deep batch
  // decision off the wide counter; no record of the channel can come in between.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_remaining_q <= '0;
      settling_q <= 1'b0;
      settle_pending_q <= 1'b0;
      settling_shown_q <= 1'b0;
    end else begin
      if (code_write) begin
        settle_remaining_q <= settle_load;
        settling_q <= settle_long;
      end else if (settle_pending_q) begin
        settle_remaining_q <= settle_late_load;
        settling_q <= settle_later;
      end else begin
        settle_remaining_q <= (settle_remaining_q == '0) ? '0 : settle_remaining_q - 1'b1;
        settling_q <= settle_remaining_q[SETTLE_W-1:1] != '0;
      end
      settle_pending_q <= send;
      if (settle_start) begin
        settling_shown_q <= settle_on;
      end else if (settle_pending_q) begin
        settling_shown_q <= settle_long;
      end else begin
        settling_shown_q <= settling_q;
      end
    end
  end

  // Show the channel L_COUNT clocks after the record time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= '0;
      counts <= '0;
      last <= '0;
    end else begin
      state.tracking <= tracking_q;
      state.settling <= settling_shown_q;
      state.locked <= locked_q;
      state.no_peak <= guard_q || timed_out_q;
      state.guard <= guard_q;
      state.run_sign <= run_sign_q;
      state.run <= run_q;
      state.ticks <= ticks_q;
      counts.left <= left_q;
      counts.right <= right_q;
      last <= last_q;
    end
  end

  assign batches = batches_q;

endmodule
