// Gain engine checker across its units

module slk_gain_engine_checker
  import slk_gain_pkg::*;
(
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                  [       GAIN_CHANNELS-1:0]        tracking,
    input logic                                                   polarity,
    input logic                  [          DEADBAND_W-1:0]        deadband,
    input logic                  [         LOOP_GAIN_W-1:0]        loop_gain,
    input logic                  [        LOOP_SHIFT_W-1:0]        loop_shift,
    input logic                  [          MAX_STEP_W-1:0]        max_step,
    input logic                  [         RUN_LIMIT_W-1:0]        run_limit,
    // Only the code limits of the channel settings and the run guard of the state are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input slk_gain_channel_t     [       GAIN_CHANNELS-1:0]        channel_settings,
    input logic                                                   code_write,
    input logic                  [      GAIN_CHANNEL_W-1:0]        code_channel,
    input logic                                                   update_valid,
    input logic                  [      GAIN_CHANNEL_W-1:0]        update_channel,
    input slk_gain_imbalance_t                                    update_imbalance,
    input logic                                                   count_record,
    input logic                                                   count_selected,
    input logic                                                   count_settle_skip,
    input logic                                                   count_out_of_window,
    input logic                                                   count_windowed,
    input slk_gain_track_state_t [       GAIN_CHANNELS-1:0]        state,
    /* verilator lint_on UNUSEDSIGNAL */
    input slk_gain_counts_t      [       GAIN_CHANNELS-1:0]        last,
    input logic                  [       GAIN_CHANNELS-1:0][CHANNEL_BATCHES_W-1:0] batches,
    input slk_gain_acc_t         [       GAIN_CHANNELS-1:0]        accumulator,
    input logic                  [GAIN_CHANNELS*CODE_W-1:0]        gain_code,
    input logic                  [       GAIN_CHANNELS-1:0]        gain_strobe
);

  localparam int unsigned LOOP_DELAY = L_UPDATE - L_TRACK;
  localparam int unsigned LOOP_HOLD = LOOP_DELAY - 1;
  localparam int unsigned AWAKE_W = 5;
  localparam int unsigned MAGNITUDE_W = IMBALANCE_W - 1;
  localparam int unsigned SUM_W = ACC_W + 2;

  typedef logic signed [SUM_W-1:0] sum_t;

  // Accumulator after one loop update, from the step and clamp of the specification
  function automatic slk_gain_acc_t loop_step(
      input slk_gain_acc_t accumulator_value, input slk_gain_imbalance_t imbalance,
      input logic polarity_value, input logic [LOOP_GAIN_W-1:0] gain_value,
      input logic [LOOP_SHIFT_W-1:0] shift_value, input logic [MAX_STEP_W-1:0] max_value,
      input logic [CODE_W-1:0] code_min, input logic [CODE_W-1:0] code_max);
    logic [MAGNITUDE_W-1:0] magnitude;
    logic [PRODUCT_W-1:0] step;
    sum_t low;
    sum_t high;
    sum_t moved;
    magnitude = imbalance < 0 ? MAGNITUDE_W'(-imbalance) : MAGNITUDE_W'(imbalance);
    step = (PRODUCT_W'(magnitude) * PRODUCT_W'(gain_value)) >> shift_value;
    if (step > max_value) step = max_value;
    low = sum_t'({code_min, CODE_FRAC_W'(0)});
    high = sum_t'({code_max, CODE_FRAC_W'(0)});
    if (sum_t'(accumulator_value) < low) low = sum_t'(accumulator_value);
    if (sum_t'(accumulator_value) > high) high = sum_t'(accumulator_value);
    if ((imbalance < 0) ^ polarity_value) moved = sum_t'(accumulator_value) + sum_t'(step);
    else moved = sum_t'(accumulator_value) - sum_t'(step);
    if (moved < low) moved = low;
    if (moved > high) moved = high;
    return ACC_W'(moved);
  endfunction

  // Count the clocks since reset, up to the longest look back
  logic [AWAKE_W-1:0] awake_q;
  logic               settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awake_q <= '0;
    end else if (awake_q != '1) begin
      awake_q <= awake_q + 1'b1;
    end
  end

  assign settled = awake_q > AWAKE_W'(L_UPDATE);

  // Keep the settings of the batch end, a host write and the shown state
  logic [L_COUNT-1:0][DEADBAND_W-1:0] deadband_q;
  logic [L_COUNT-1:0][RUN_LIMIT_W-1:0] run_limit_q;
  logic [GAIN_CHANNELS-1:0]            host_write_q;
  logic [MAX_STEP_W-1:0]               max_step_q;
  slk_gain_imbalance_t [LOOP_DELAY-1:0] imbalance_q;

  always_ff @(posedge clk) begin
    max_step_q <= max_step;
    imbalance_q <= {imbalance_q[LOOP_DELAY-2:0], update_imbalance};
    deadband_q <= {deadband_q[L_COUNT-2:0], deadband};
    run_limit_q <= {run_limit_q[L_COUNT-2:0], run_limit};
    for (int channel = 0; channel < GAIN_CHANNELS; channel++) begin
      host_write_q[channel] <= code_write && code_channel == GAIN_CHANNEL_W'(channel);
    end
  end

  // Judge every batch from the registers that show it
  for (genvar channel = 0; channel < GAIN_CHANNELS; channel++) begin : g_channel
    localparam logic [GAIN_CHANNEL_W-1:0] CHANNEL = GAIN_CHANNEL_W'(channel);

    logic                   guard_q;
    logic                   run_sign_q;
    logic [RUN_LIMIT_W-1:0] run_q;
    slk_gain_acc_t          accumulator_q;
    logic [CODE_W-1:0]      code_min_q;
    logic [CODE_W-1:0]      code_max_q;
    logic [CHANNEL_BATCHES_W-1:0] batches_q;
    slk_gain_imbalance_t    batch_error;
    logic [IMBALANCE_W-1:0] magnitude;
    logic [RUN_LIMIT_W-1:0] run_next;
    logic                   batch_seen;
    logic                   sends;
    logic                   loop_moved;
    slk_gain_acc_t          stepped;
    sum_t                   old_value;
    sum_t                   new_value;
    sum_t                   low;
    sum_t                   high;

    always_ff @(posedge clk) begin
      guard_q <= state[channel].guard;
      run_sign_q <= state[channel].run_sign;
      run_q <= state[channel].run;
      batches_q <= batches[channel];
      accumulator_q <= accumulator[channel];
      code_min_q <= channel_settings[channel].code_min;
      code_max_q <= channel_settings[channel].code_max;
    end

    always_comb begin
      batch_seen = batches[channel] != batches_q;
      batch_error = slk_gain_imbalance_t'(last[channel].right)
          - slk_gain_imbalance_t'(last[channel].left);
      magnitude = batch_error < 0 ? -batch_error : batch_error;
      if (run_q == '0 || run_sign_q != (batch_error > 0)) begin
        run_next = RUN_LIMIT_W'(1);
      end else if (run_q == '1) begin
        run_next = run_q;
      end else begin
        run_next = run_q + 1'b1;
      end
      sends = batch_seen && !guard_q && magnitude > IMBALANCE_W'(deadband_q[L_COUNT-1])
          && !(run_limit_q[L_COUNT-1] != '0 && run_next == run_limit_q[L_COUNT-1]);

      loop_moved = !host_write_q[channel]
          && (accumulator[channel] != accumulator_q || gain_strobe[channel]);

      stepped = loop_step(accumulator_q, imbalance_q[LOOP_DELAY-1], polarity, loop_gain,
                          loop_shift, max_step, channel_settings[channel].code_min,
                          channel_settings[channel].code_max);

      old_value = sum_t'(accumulator_q);
      new_value = sum_t'(accumulator[channel]);
      low = sum_t'({code_min_q, CODE_FRAC_W'(0)});
      high = sum_t'({code_max_q, CODE_FRAC_W'(0)});
      if (old_value < low) low = old_value;
      if (old_value > high) high = old_value;
    end

    // The disable condition reads rst_n after the clock edge, which leaves the last clock of
    // a reset live. Every attempt therefore also needs rst_n as sampled, and an attempt that
    // looks back needs the clocks it reads out of reset.

    // Every acting batch that the guard lets through, and no other, updates its channel
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && settled && sends && $past(tracking[channel], 1) && $past(tracking[channel], 2)
        && $past(tracking[channel], 3) && $past(tracking[channel], 4)
        && $past(tracking[channel], 5)
        |-> $past(update_valid && update_channel == CHANNEL) && $past(update_imbalance) == batch_error)
    else $error("engine: channel %0d batch of e %0d sent no update", channel, batch_error);

    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && settled && update_valid && update_channel == CHANNEL |=> sends)
    else $error("engine: update of channel %0d without an acting batch", channel);

    // No update of a channel held by the guard
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && settled && update_valid && update_channel == CHANNEL
        |-> !state[channel].guard ##1 !state[channel].guard)
    else $error("engine: update of channel %0d under its guard", channel);

    // The loop writes each update once, unless the channel stops before the write
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && (update_valid && update_channel == CHANNEL && tracking[channel])
        ##1 tracking[channel] [* LOOP_HOLD]
        |=> accumulator[channel] == stepped)
    else $error("engine: channel %0d accumulator %h after an update", channel,
                accumulator[channel]);

    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && settled && loop_moved
        |-> $past(update_valid && update_channel == CHANNEL, LOOP_DELAY)
            && $past(tracking[channel], 1) && $past(tracking[channel], 2)
            && $past(tracking[channel], 3) && $past(tracking[channel], 4)
            && $past(tracking[channel], 5) && $past(tracking[channel], 6)
            && $past(tracking[channel], 7))
    else $error("engine: channel %0d code written without a live update", channel);

    // A loop write moves by at most MAX_STEP and never away from the limits
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && settled && !host_write_q[channel]
        |-> new_value - old_value <= sum_t'(max_step_q)
            && old_value - new_value <= sum_t'(max_step_q)
            && new_value >= low && new_value <= high)
    else $error("engine: channel %0d accumulator %h to %h out of its step or limits", channel,
                old_value, new_value);

    // A code changes only with its strobe
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && settled
        && gain_code[channel*CODE_W+:CODE_W] != $past(gain_code[channel*CODE_W+:CODE_W])
        |-> gain_strobe[channel])
    else $error("engine: channel %0d code changed without its strobe", channel);
  end

  // Every selected record is counted once after the selection
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> count_selected == (count_settle_skip || count_out_of_window || count_windowed))
  else $error("engine: selected %b, settle skip %b, out of window %b, windowed %b",
              count_selected, count_settle_skip, count_out_of_window, count_windowed);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> $onehot0({count_settle_skip, count_out_of_window, count_windowed}))
  else $error("engine: a record counted twice");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && count_selected |-> count_record)
  else $error("engine: a selected record not counted as framed");

endmodule

bind slk_gain_top slk_gain_engine_checker u_engine_checker (
    .clk(clk),
    .rst_n(rst_n),
    .tracking(settings.tracking),
    .polarity(settings.global_settings.polarity),
    .deadband(settings.global_settings.deadband),
    .loop_gain(settings.global_settings.loop_gain),
    .loop_shift(settings.global_settings.loop_shift),
    .max_step(settings.global_settings.max_step),
    .run_limit(settings.global_settings.run_limit),
    .channel_settings(settings.channel_settings),
    .code_write(settings.code_write),
    .code_channel(settings.code_channel),
    .update_valid(update.valid),
    .update_channel(update.channel),
    .update_imbalance(update.imbalance),
    .count_record(count.record),
    .count_selected(count.selected),
    .count_settle_skip(count.settle_skip),
    .count_out_of_window(count.out_of_window),
    .count_windowed(count.windowed),
    .state(status.state),
    .last(status.last),
    .batches(status.batches),
    .accumulator(status.accumulator),
    .gain_code(gain_code),
    .gain_strobe(gain_strobe)
);
