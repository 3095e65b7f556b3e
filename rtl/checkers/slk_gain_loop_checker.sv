// Gain loop checker

module slk_gain_loop_checker
  import slk_gain_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = GAIN_CHANNELS
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                [       GAIN_CHANNELS-1:0] tracking,
    input logic                                           polarity,
    input logic                [         LOOP_GAIN_W-1:0] loop_gain,
    input logic                [        LOOP_SHIFT_W-1:0] loop_shift,
    input logic                [          MAX_STEP_W-1:0] max_step,
    // Only the code limits of the channel settings are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input slk_gain_channel_t   [       GAIN_CHANNELS-1:0] channel_settings,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                           code_write,
    input logic                [      GAIN_CHANNEL_W-1:0] code_channel,
    input logic                [              CODE_W-1:0] code_value,
    input logic                                           update_valid,
    input logic                [      GAIN_CHANNEL_W-1:0] update_channel,
    input slk_gain_imbalance_t                            update_imbalance,
    input logic                                           count_update,
    input logic                                           count_limit,
    input slk_gain_acc_t       [       GAIN_CHANNELS-1:0] accumulator,
    input logic                [       GAIN_CHANNELS-1:0] at_limit,
    input logic                [GAIN_CHANNELS*CODE_W-1:0] gain_code,
    input logic                [       GAIN_CHANNELS-1:0] gain_strobe
);

  // Ages of an update in the loop: 0 in clock t_b + L_TRACK, WRITE_AGE in the
  // clock of its write and DONE_AGE in the clock that shows it
  localparam int unsigned WRITE_AGE = L_UPDATE - 1 - L_TRACK;
  localparam int unsigned DONE_AGE = WRITE_AGE + 1;
  localparam int unsigned WIDE_W = 48;
  localparam slk_gain_acc_t ACC_RESET = {CODE_RESET, CODE_FRAC_W'(0)};
  localparam int signed IMBALANCE_LIMIT = 1 << BATCH_LOG2_MAX;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic [GAIN_CHANNEL_W-1:0] channel_t;

  // Shadow of the updates in the loop, cancelled by the live tracking
  logic                [              DONE_AGE:1]             entered_q;
  logic                [              DONE_AGE:1]             live_q;
  channel_t            [              DONE_AGE:1]             channel_q;
  slk_gain_imbalance_t [              DONE_AGE:1]             imbalance_q;
  logic                [       GAIN_CHANNELS-1:0]             host_write_q;
  logic                [              CODE_W-1:0]             host_value_q;
  slk_gain_acc_t       [       GAIN_CHANNELS-1:0]             accumulator_q;
  logic                [       GAIN_CHANNELS-1:0]             at_limit_q;
  logic                [GAIN_CHANNELS*CODE_W-1:0]             gain_code_q;
  logic                                                       in_reset_q;
  logic                                                       out_of_reset_q;
  logic                                                       count_update_q;
  logic                                                       count_limit_q;
  slk_gain_acc_t                                              old_q;
  wide_t                                                      expected_q;
  logic                                                       expected_clamp_q;
  logic                                                       raise_q;
  logic                [          MAX_STEP_W-1:0]             max_step_q;
  slk_gain_acc_t                                              low_limit_q;
  slk_gain_acc_t                                              high_limit_q;
  logic                [         LOOP_GAIN_W-1:0]             loop_gain_q;
  logic                [        LOOP_SHIFT_W-1:0]             loop_shift_q;
  logic                                                       polarity_q;
  logic                [       GAIN_CHANNELS-1:0][CODE_W-1:0] code_min_q;
  logic                [       GAIN_CHANNELS-1:0][CODE_W-1:0] code_max_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entered_q <= '0;
      live_q <= '0;
      host_write_q <= '0;
      out_of_reset_q <= 1'b0;
    end else begin
      entered_q[1] <= update_valid;
      live_q[1] <= update_valid && tracking[update_channel];
      for (int age = 2; age <= DONE_AGE; age++) begin
        entered_q[age] <= entered_q[age-1];
        live_q[age] <= live_q[age-1] && tracking[channel_q[age-1]];
      end
      for (int channel = 0; channel < GAIN_CHANNELS; channel++) begin
        host_write_q[channel] <= code_write && 32'(code_channel) == channel;
      end
      out_of_reset_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    channel_q[1]   <= update_channel;
    imbalance_q[1] <= update_imbalance;
    for (int age = 2; age <= DONE_AGE; age++) begin
      channel_q[age]   <= channel_q[age-1];
      imbalance_q[age] <= imbalance_q[age-1];
    end
    host_value_q <= code_value;
    accumulator_q <= accumulator;
    at_limit_q <= at_limit;
    gain_code_q <= gain_code;
    in_reset_q <= !rst_n;
    count_update_q <= count_update;
    count_limit_q <= count_limit;
    loop_gain_q <= loop_gain;
    loop_shift_q <= loop_shift;
    polarity_q <= polarity;
    for (int channel = 0; channel < GAIN_CHANNELS; channel++) begin
      code_min_q[channel] <= channel_settings[channel].code_min;
      code_max_q[channel] <= channel_settings[channel].code_max;
    end
  end

  // Model the step of the update in its write clock in wide signed arithmetic
  channel_t write_channel;
  wide_t    magnitude;
  wide_t    step;
  wide_t    delta;
  wide_t    present;
  wide_t    low;
  wide_t    high;
  wide_t    target;
  wide_t    result;
  logic     clamp;

  always_comb begin
    write_channel = channel_q[WRITE_AGE];
    magnitude = imbalance_q[WRITE_AGE] < 0 ? -wide_t'(imbalance_q[WRITE_AGE])
        : wide_t'(imbalance_q[WRITE_AGE]);
    step = (magnitude * wide_t'(loop_gain)) >>> loop_shift;
    if (step > wide_t'(max_step)) begin
      step = wide_t'(max_step);
    end
    if ((imbalance_q[WRITE_AGE] > 0) == polarity) begin
      delta = step;
    end else begin
      delta = -step;
    end
    present = wide_t'(accumulator[write_channel]);
    low = wide_t'(channel_settings[write_channel].code_min) * 256;
    high = wide_t'(channel_settings[write_channel].code_max) * 256;
    if (present < low) begin
      low = present;
    end
    if (present > high) begin
      high = present;
    end
    target = present + delta;
    clamp  = target < low || target > high;
    result = target < low ? low : target > high ? high : target;
  end

  always_ff @(posedge clk) begin
    old_q <= accumulator[write_channel];
    expected_q <= result;
    expected_clamp_q <= clamp;
    raise_q <= delta > 0;
    max_step_q <= max_step;
    low_limit_q <= {channel_settings[write_channel].code_min, CODE_FRAC_W'(0)};
    high_limit_q <= {channel_settings[write_channel].code_max, CODE_FRAC_W'(0)};
  end

  // Collect per-channel conditions
  logic                              done;
  channel_t                          done_channel;
  slk_gain_acc_t                     done_value;
  logic                              done_changed;
  logic          [GAIN_CHANNELS-1:0] done_onehot;
  logic          [GAIN_CHANNELS-1:0] busy;
  logic          [GAIN_CHANNELS-1:0] expected_strobe;
  logic          [GAIN_CHANNELS-1:0] code_moved;
  logic          [GAIN_CHANNELS-1:0] accumulator_moved;
  logic          [GAIN_CHANNELS-1:0] limit_moved;
  logic          [GAIN_CHANNELS-1:0] settings_moved;
  logic          [GAIN_CHANNELS-1:0] code_mismatch;
  logic          [GAIN_CHANNELS-1:0] host_mismatch;
  logic          [GAIN_CHANNELS-1:0] idle_mismatch;
  logic                              first;
  logic                              repeated;
  logic                              meets_write;
  logic                              global_moved;
  slk_gain_acc_t                     move;

  always_comb begin
    done = live_q[DONE_AGE];
    done_channel = channel_q[DONE_AGE];
    done_value = accumulator[done_channel];
    done_changed = done && done_value[ACC_W-1:CODE_FRAC_W] != old_q[ACC_W-1:CODE_FRAC_W];
    move = done_value >= old_q ? done_value - old_q : old_q - done_value;
    first = rst_n && in_reset_q;
    repeated = 1'b0;
    meets_write = code_write && update_valid && update_channel == code_channel
        && tracking[code_channel];
    global_moved = loop_gain != loop_gain_q || loop_shift != loop_shift_q
        || max_step != max_step_q || polarity != polarity_q;
    for (int age = 1; age <= WRITE_AGE; age++) begin
      if (update_valid && entered_q[age] && channel_q[age] == update_channel) begin
        repeated = 1'b1;
      end
      if (code_write && live_q[age] && channel_q[age] == code_channel
          && tracking[code_channel]) begin
        meets_write = 1'b1;
      end
    end
    for (int channel = 0; channel < GAIN_CHANNELS; channel++) begin
      done_onehot[channel] = done && 32'(done_channel) == channel;
      busy[channel] = 1'b0;
      for (int age = 1; age <= WRITE_AGE; age++) begin
        if (live_q[age] && 32'(channel_q[age]) == channel) begin
          busy[channel] = 1'b1;
        end
      end
      expected_strobe[channel] = (host_write_q[channel] && channel < NUM_CHANNELS)
          || (done_onehot[channel] && done_changed);
      code_moved[channel] = gain_code[channel*CODE_W+:CODE_W]
          != gain_code_q[channel*CODE_W+:CODE_W];
      accumulator_moved[channel] = accumulator[channel] != accumulator_q[channel];
      limit_moved[channel] = at_limit[channel] != at_limit_q[channel];
      settings_moved[channel] = channel_settings[channel].code_min != code_min_q[channel]
          || channel_settings[channel].code_max != code_max_q[channel];
      code_mismatch[channel] = gain_code[channel*CODE_W+:CODE_W]
          != accumulator[channel][ACC_W-1:CODE_FRAC_W];
      host_mismatch[channel] = host_write_q[channel]
          && (accumulator[channel] != {host_value_q, CODE_FRAC_W'(0)} || at_limit[channel]);
      idle_mismatch[channel] = channel >= NUM_CHANNELS
          && (accumulator[channel] != ACC_RESET || at_limit[channel] || gain_strobe[channel]);
    end
  end

  // Reset and clock 0
  assert property (@(posedge clk) !rst_n |-> gain_strobe == '0)
  else $error("loop: gain_strobe %b in reset", $sampled(gain_strobe));

  assert property (@(posedge clk) !rst_n |-> gain_code == {GAIN_CHANNELS{CODE_RESET}})
  else $error("loop: a gain_code is not CODE_RESET in reset");

  assert property (@(posedge clk) first |-> gain_strobe == '1)
  else $error("loop: gain_strobe %b in clock 0, all ones expected", $sampled(gain_strobe));

  assert property (@(posedge clk) first |-> accumulator == {GAIN_CHANNELS{ACC_RESET}}
      && at_limit == '0)
  else $error("loop: an accumulator or AT_LIMIT is not at its reset value in clock 0");

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled, and an attempt that
  // looks back needs the clocks it reads out of reset.

  // Codes and strobes
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> code_mismatch == '0)
  else
    $error(
        "loop: gain_code differs from the integer part of the accumulator, channels %b",
        $sampled(
            code_mismatch
        )
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && out_of_reset_q |-> (code_moved & ~gain_strobe) == '0)
  else
    $error(
        "loop: a code changed without its strobe, channels %b", $sampled(code_moved & ~gain_strobe)
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && out_of_reset_q |-> gain_strobe == expected_strobe)
  else
    $error(
        "loop: gain_strobe %b where %b was expected",
        $sampled(
            gain_strobe
        ),
        $sampled(
            expected_strobe
        )
    );

  // Only an uncancelled update or a host write changes an accumulator or AT_LIMIT
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && out_of_reset_q |-> ((accumulator_moved | limit_moved) & ~done_onehot & ~host_write_q) == '0)
  else
    $error(
        "loop: an accumulator changed with no update or host write, channels %b",
        $sampled(
            (accumulator_moved | limit_moved) & ~done_onehot & ~host_write_q
        )
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && out_of_reset_q && entered_q[DONE_AGE] && !done
      |-> !accumulator_moved[done_channel] || host_write_q[done_channel])
  else $error("loop: a cancelled update of channel %0d wrote its code", $sampled(done_channel));

  // Result of every update
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && done |-> wide_t'(done_value) == expected_q)
  else
    $error(
        "loop: channel %0d accumulator 0x%06x after an update, 0x%06x expected",
        $sampled(
            done_channel
        ),
        $sampled(
            done_value
        ),
        $sampled(
            expected_q
        )
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && done |-> at_limit[done_channel] == expected_clamp_q)
  else
    $error(
        "loop: channel %0d AT_LIMIT %0d after an update, %0d expected",
        $sampled(
            done_channel
        ),
        $sampled(
            at_limit[done_channel]
        ),
        $sampled(
            expected_clamp_q
        )
    );

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && done |-> move <= max_step_q)
  else
    $error(
        "loop: channel %0d moved from 0x%06x to 0x%06x, more than MAX_STEP",
        $sampled(
            done_channel
        ),
        $sampled(
            old_q
        ),
        $sampled(
            done_value
        )
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && done |-> raise_q ? done_value >= old_q : done_value <= old_q)
  else $error("loop: channel %0d moved against its step", $sampled(done_channel));

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && done && done_value < old_q |-> done_value >= low_limit_q)
  else $error("loop: channel %0d moved down past CODE_MIN", $sampled(done_channel));

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && done && done_value > old_q |-> done_value <= high_limit_q)
  else $error("loop: channel %0d moved up past CODE_MAX", $sampled(done_channel));

  // Counter strobes
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && out_of_reset_q |-> count_update_q == done_changed)
  else
    $error(
        "loop: count.update %0d for a write that changed the code %0d",
        $sampled(
            count_update_q
        ),
        $sampled(
            done_changed
        )
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && out_of_reset_q |-> count_limit_q == (done && expected_clamp_q))
  else
    $error(
        "loop: count.limit %0d where the clamp was %0d",
        $sampled(
            count_limit_q
        ),
        $sampled(
            done && expected_clamp_q
        )
    );

  // Host code writes
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && out_of_reset_q |-> host_mismatch == '0)
  else
    $error(
        "loop: a host code write did not load its code or clear AT_LIMIT, channels %b",
        $sampled(
            host_mismatch
        )
    );

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && code_write |-> !tracking[code_channel])
  else $error("loop: code write of channel %0d while it tracks", $sampled(code_channel));

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !meets_write)
  else
    $error(
        "loop: code write of channel %0d meets an update of that channel", $sampled(code_channel)
    );

  // Hazards the loop relies on
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !repeated)
  else
    $error("loop: second update of channel %0d while one is in the loop", $sampled(update_channel));

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && out_of_reset_q && busy != '0 |-> !global_moved)
  else $error("loop: a loop setting changed while an update was in the loop");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && out_of_reset_q |-> (busy & settings_moved) == '0)
  else
    $error(
        "loop: code limits changed while an update of the channel was in the loop, channels %b",
        $sampled(
            busy & settings_moved
        )
    );

  // Inputs in range
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && update_valid |-> int'(update_imbalance) <= IMBALANCE_LIMIT
      && int'(update_imbalance) >= -IMBALANCE_LIMIT)
  else $error("loop: imbalance %0d out of range", $sampled(update_imbalance));

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && update_valid |-> 32'(update_channel) < NUM_CHANNELS)
  else $error("loop: update of channel %0d, which does not exist", $sampled(update_channel));

  // Channels that do not exist
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && out_of_reset_q |-> idle_mismatch == '0)
  else
    $error(
        "loop: a channel past NUM_CHANNELS left its reset state, channels %b",
        $sampled(
            idle_mismatch
        )
    );

endmodule

bind slk_gain_loop slk_gain_loop_checker #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .tracking(settings.tracking),
    .polarity(settings.global_settings.polarity),
    .loop_gain(settings.global_settings.loop_gain),
    .loop_shift(settings.global_settings.loop_shift),
    .max_step(settings.global_settings.max_step),
    .channel_settings(settings.channel_settings),
    .code_write(settings.code_write),
    .code_channel(settings.code_channel),
    .code_value(settings.code_value),
    .update_valid(update.valid),
    .update_channel(update.channel),
    .update_imbalance(update.imbalance),
    .count_update(count.update),
    .count_limit(count.limit),
    .accumulator(status.accumulator),
    .at_limit(status.at_limit),
    .gain_code(gain_code),
    .gain_strobe(gain_strobe)
);
