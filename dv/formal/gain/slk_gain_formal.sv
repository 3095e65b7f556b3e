// Gain engine formal harness

module slk_gain_formal
  import slk_pkg::BEAT_W;
  import slk_gain_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned BATCH_LOG2 = BATCH_LOG2_MIN,
    parameter bit CHECK_UPDATES = 1'b1,
    parameter bit CHECK_LOOP = 1'b1,
    parameter bit CHECK_LOOP_VALUE = 1'b1,
    parameter bit CHECK_CODES = 1'b1,
    parameter bit CHECK_RECORDS = 1'b1,
    parameter bit CHECK_INVARIANTS = 1'b1,
    parameter bit CHECK_COVER = 1'b0
) (
    input logic                                 clk,
    input logic                                 s_axis_tvalid,
    input logic              [      BEAT_W-1:0] s_axis_tdata,
    input logic                                 s_axis_tlast,
    input logic                                 write,
    input logic              [             2:0] write_kind,
    input logic              [GAIN_CHANNEL_W-1:0] write_channel,
    input logic              [            31:0] write_data,
    input slk_gain_global_t                     write_global,
    input slk_gain_channel_t                    write_settings
);

  localparam int unsigned LOOP_DELAY = L_UPDATE - L_TRACK;
  localparam int unsigned HISTORY = L_UPDATE;
  localparam int unsigned WRITE_GAP = GAIN_WAIT_STATES + 1;
  localparam int unsigned MAGNITUDE_W = IMBALANCE_W - 1;
  localparam int unsigned SUM_W = ACC_W + 2;
  localparam logic [2:0] WRITE_CTRL = 3'd0;
  localparam logic [2:0] WRITE_TRACK = 3'd1;
  localparam logic [2:0] WRITE_GLOBAL = 3'd2;
  localparam logic [2:0] WRITE_CHANNEL = 3'd3;
  localparam logic [2:0] WRITE_CODE = 3'd4;
  localparam slk_gain_acc_t ACC_RESET = {CODE_RESET, CODE_FRAC_W'(0)};
  localparam logic [GAIN_CHANNELS-1:0] USED = GAIN_CHANNELS'((32'd1 << NUM_CHANNELS) - 1);

  typedef logic signed [SUM_W-1:0] sum_t;

  // Accumulator after one loop update, from the specification's step and clamp
  function automatic slk_gain_acc_t loop_step(input slk_gain_acc_t accumulator,
                                              input slk_gain_imbalance_t imbalance,
                                              input slk_gain_global_t global_value,
                                              input slk_gain_channel_t channel_value);
    logic [MAGNITUDE_W-1:0] magnitude;
    logic [PRODUCT_W-1:0] step;
    sum_t low;
    sum_t high;
    sum_t moved;
    magnitude = imbalance < 0 ? MAGNITUDE_W'(-imbalance) : MAGNITUDE_W'(imbalance);
    step = (PRODUCT_W'(magnitude) * PRODUCT_W'(global_value.loop_gain)) >> global_value.loop_shift;
    if (step > global_value.max_step) step = global_value.max_step;
    low = sum_t'({channel_value.code_min, CODE_FRAC_W'(0)});
    high = sum_t'({channel_value.code_max, CODE_FRAC_W'(0)});
    if (sum_t'(accumulator) < low) low = sum_t'(accumulator);
    if (sum_t'(accumulator) > high) high = sum_t'(accumulator);
    if ((imbalance < 0) ^ global_value.polarity) moved = sum_t'(accumulator) + sum_t'(step);
    else moved = sum_t'(accumulator) - sum_t'(step);
    if (moved < low) moved = low;
    if (moved > high) moved = high;
    return ACC_W'(moved);
  endfunction

  // Tell whether an update was clamped
  function automatic logic loop_clamped(input slk_gain_acc_t accumulator,
                                        input slk_gain_imbalance_t imbalance,
                                        input slk_gain_global_t global_value,
                                        input slk_gain_channel_t channel_value);
    logic [MAGNITUDE_W-1:0] magnitude;
    logic [PRODUCT_W-1:0] step;
    sum_t low;
    sum_t high;
    sum_t moved;
    magnitude = imbalance < 0 ? MAGNITUDE_W'(-imbalance) : MAGNITUDE_W'(imbalance);
    step = (PRODUCT_W'(magnitude) * PRODUCT_W'(global_value.loop_gain)) >> global_value.loop_shift;
    if (step > global_value.max_step) step = global_value.max_step;
    low = sum_t'({channel_value.code_min, CODE_FRAC_W'(0)});
    high = sum_t'({channel_value.code_max, CODE_FRAC_W'(0)});
    if (sum_t'(accumulator) < low) low = sum_t'(accumulator);
    if (sum_t'(accumulator) > high) high = sum_t'(accumulator);
    if ((imbalance < 0) ^ global_value.polarity) moved = sum_t'(accumulator) + sum_t'(step);
    else moved = sum_t'(accumulator) - sum_t'(step);
    return moved < low || moved > high;
  endfunction

  // Reset in the first clock only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Registers: one write completes at most every WRITE_GAP + 1 clocks
  logic                                         enable_q;
  logic              [GAIN_CHANNELS-1:0]        track_q;
  slk_gain_global_t                             global_q;
  slk_gain_channel_t [GAIN_CHANNELS-1:0]        channel_q;
  logic              [              1:0]        gap_q;
  logic                                         global_write;
  logic                                         channel_write;
  logic                                         code_write;
  slk_gain_channel_t                            written_settings;

  always_comb begin
    written_settings = channel_q[write_channel];
    global_write = write && write_kind == WRITE_GLOBAL && !enable_q;
    channel_write = write && write_kind == WRITE_CHANNEL && !track_q[write_channel];
    code_write = write && write_kind == WRITE_CODE && !track_q[write_channel]
        && write_data[CODE_W-1:0] >= written_settings.code_min
        && write_data[CODE_W-1:0] <= written_settings.code_max;
  end

  always_comb assume (rst_n || !write);
  always_comb assume (gap_q == '0 || !write);
  always_comb assume (write_global.batch_log2 == BATCH_LOG2_W'(BATCH_LOG2));
  always_comb assume (write_settings.code_min <= write_settings.code_max);

  // Stored settings start at any legal value
  always_comb assume (global_q.batch_log2 == BATCH_LOG2_W'(BATCH_LOG2));
  for (genvar channel = 0; channel < GAIN_CHANNELS; channel++) begin : g_settings
    always_comb assume (channel_q[channel].code_min <= channel_q[channel].code_max);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      track_q <= '0;
      gap_q <= '0;
    end else begin
      gap_q <= write ? 2'(WRITE_GAP) : (gap_q == '0 ? '0 : gap_q - 1'b1);
      if (write && write_kind == WRITE_CTRL) enable_q <= write_data[GAIN_CTRL_ENABLE];
      if (write && write_kind == WRITE_TRACK) track_q <= write_data[GAIN_CHANNELS-1:0] & USED;
    end
    if (rst_n && global_write) global_q <= write_global;
    if (rst_n && channel_write) channel_q[write_channel] <= write_settings;
  end

  // Units
  slk_gain_config_if settings ();
  slk_gain_hit_if hit ();
  slk_gain_update_if update ();
  slk_gain_count_if count ();
  slk_gain_status_if status ();

  logic [GAIN_CHANNELS*CODE_W-1:0] gain_code;
  logic [       GAIN_CHANNELS-1:0] gain_strobe;
  logic                            s_axis_tready;

  always_comb begin
    settings.enable = enable_q;
    settings.tracking = track_q & {GAIN_CHANNELS{enable_q}};
    settings.global_settings = global_q;
    settings.channel_settings = channel_q;
    settings.code_write = code_write;
    settings.code_channel = write_channel;
    settings.code_value = write_data[CODE_W-1:0];
  end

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

  slk_gain_tracker #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .settings(settings.tracker),
      .hit(hit.sink),
      .update(update.source),
      .count(count.tracker),
      .status(status.tracker)
  );

  slk_gain_loop #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_loop (
      .clk(clk),
      .rst_n(rst_n),
      .settings(settings.loop),
      .update(update.sink),
      .count(count.loop),
      .status(status.loop),
      .gain_code(gain_code),
      .gain_strobe(gain_strobe)
  );

  // Keep the recent updates, tracking, host writes and shown state
  logic                                                   started_out_q;
  logic                  [    HISTORY-1:0]                update_valid_h;
  logic                  [    HISTORY-1:0][GAIN_CHANNEL_W-1:0] update_channel_h;
  slk_gain_imbalance_t   [    HISTORY-1:0]                update_imbalance_h;
  logic                  [    HISTORY-1:0][GAIN_CHANNELS-1:0] tracking_h;
  logic                  [GAIN_CHANNELS-1:0]              host_write_q;
  logic                  [     CODE_W-1:0]                host_value_q;
  slk_gain_acc_t         [GAIN_CHANNELS-1:0]              accumulator_q;
  logic                  [GAIN_CHANNELS*CODE_W-1:0]       gain_code_q;
  slk_gain_track_state_t [GAIN_CHANNELS-1:0]              state_q;
  logic                  [GAIN_CHANNELS-1:0][CHANNEL_BATCHES_W-1:0] batches_q;
  slk_gain_global_t                                       global_past_q;
  logic                  [    L_COUNT-1:0][DEADBAND_W-1:0] deadband_h;
  logic                  [    L_COUNT-1:0][RUN_LIMIT_W-1:0] run_limit_h;
  slk_gain_channel_t     [GAIN_CHANNELS-1:0]              channel_past_q;

  always_ff @(posedge clk) begin
    started_out_q <= rst_n;
    if (!rst_n) begin
      update_valid_h <= '0;
      tracking_h <= '0;
      host_write_q <= '0;
    end else begin
      update_valid_h <= {update_valid_h[HISTORY-2:0], update.valid};
      tracking_h <= {tracking_h[HISTORY-2:0], settings.tracking};
      for (int channel = 0; channel < GAIN_CHANNELS; channel++) begin
        host_write_q[channel] <= code_write && write_channel == GAIN_CHANNEL_W'(channel);
      end
    end
    update_channel_h <= {update_channel_h[HISTORY-2:0], update.channel};
    update_imbalance_h <= {update_imbalance_h[HISTORY-2:0], update.imbalance};
    host_value_q <= write_data[CODE_W-1:0];
    accumulator_q <= status.accumulator;
    gain_code_q <= gain_code;
    state_q <= status.state;
    batches_q <= status.batches;
    global_past_q <= global_q;
    deadband_h <= {deadband_h[L_COUNT-2:0], global_q.deadband};
    run_limit_h <= {run_limit_h[L_COUNT-2:0], global_q.run_limit};
    channel_past_q <= channel_q;
  end

  // Judge every batch from the registers that show it
  logic          [GAIN_CHANNELS-1:0] batch_seen;
  logic          [GAIN_CHANNELS-1:0] expect_send;
  slk_gain_imbalance_t [GAIN_CHANNELS-1:0] batch_error;
  logic          [GAIN_CHANNELS-1:0] loop_due;
  logic          [GAIN_CHANNELS-1:0] loop_moved;

  for (genvar channel = 0; channel < GAIN_CHANNELS; channel++) begin : g_judge
    logic [IMBALANCE_W-1:0] magnitude;
    logic [RUN_LIMIT_W-1:0] run_next;
    logic                   acting;
    logic                   fires;
    logic                   tracked;
    logic                   loop_tracked;

    always_comb begin
      batch_seen[channel] = started_out_q && status.batches[channel] != batches_q[channel];
      batch_error[channel] = slk_gain_imbalance_t'(status.last[channel].right)
          - slk_gain_imbalance_t'(status.last[channel].left);
      magnitude = batch_error[channel] < 0 ? -batch_error[channel] : batch_error[channel];
      // Judge with the settings of the batch end, which a disable may let change since
      acting = !state_q[channel].guard && magnitude > IMBALANCE_W'(deadband_h[L_COUNT-1]);
      if (state_q[channel].run == '0 || state_q[channel].run_sign != (batch_error[channel] > 0)) begin
        run_next = RUN_LIMIT_W'(1);
      end else if (state_q[channel].run == '1) begin
        run_next = state_q[channel].run;
      end else begin
        run_next = state_q[channel].run + 1'b1;
      end
      fires = run_limit_h[L_COUNT-1] != '0 && run_next == run_limit_h[L_COUNT-1];

      // Live tracking from the clock after the batch end to the update
      tracked = 1'b1;
      for (int age = 0; age < L_TRACK; age++) tracked &= tracking_h[age][channel];
      expect_send[channel] = batch_seen[channel] && acting && !fires && tracked;

      // Live tracking from the update to the loop's write
      loop_tracked = 1'b1;
      for (int age = 0; age < LOOP_DELAY; age++) loop_tracked &= tracking_h[age][channel];
      loop_due[channel] = update_valid_h[LOOP_DELAY-1] && loop_tracked
          && update_channel_h[LOOP_DELAY-1] == GAIN_CHANNEL_W'(channel);
      loop_moved[channel] = started_out_q && !host_write_q[channel]
          && (status.accumulator[channel] != accumulator_q[channel] || gain_strobe[channel]);
    end
  end

  // Invariants of the tracker channels that make the proofs inductive
  if (CHECK_INVARIANTS) begin : gen_invariants
    for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel
      always_comb begin
        if (rst_n) begin
          assert (u_tracker.g_channel[channel].g_used.u_channel.total_q
              == u_tracker.g_channel[channel].g_used.u_channel.left_q
              + u_tracker.g_channel[channel].g_used.u_channel.right_q);
          assert (u_tracker.g_channel[channel].g_used.u_channel.imbalance_q
              == slk_gain_imbalance_t'(u_tracker.g_channel[channel].g_used.u_channel.right_q)
              - slk_gain_imbalance_t'(u_tracker.g_channel[channel].g_used.u_channel.left_q));
          assert (u_tracker.g_channel[channel].g_used.u_channel.total_q
              < SIDE_COUNT_W'(1 << BATCH_LOG2));
          assert (u_tracker.g_channel[channel].g_used.u_channel.left_q
              <= u_tracker.g_channel[channel].g_used.u_channel.total_q);
          assert (u_tracker.g_channel[channel].g_used.u_channel.right_q
              <= u_tracker.g_channel[channel].g_used.u_channel.total_q);
          assert (u_tracker.g_channel[channel].g_used.u_channel.tracking_q
              || u_tracker.g_channel[channel].g_used.u_channel.total_q == '0);
          assert (!u_tracker.g_channel[channel].g_used.u_channel.tracking_q
              || !u_tracker.run_limit_on_q
              || u_tracker.g_channel[channel].g_used.u_channel.guard_q
              || u_tracker.g_channel[channel].g_used.u_channel.run_q
              <= u_tracker.run_limit_last_q);
        end
      end
    end
  end

  // Property 1: every acting batch that is neither held nor cancelled gives one update
  if (CHECK_UPDATES) begin : gen_updates
    for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel
      always_comb begin
        if (rst_n) begin
          assert (expect_send[channel] == (update_valid_h[0]
              && update_channel_h[0] == GAIN_CHANNEL_W'(channel)));
          assert (!expect_send[channel] || update_imbalance_h[0] == batch_error[channel]);
        end
      end

      // Property 2: no update of a channel held by the guard
      always_comb begin
        if (rst_n && update_valid_h[0] && update_channel_h[0] == GAIN_CHANNEL_W'(channel)) begin
          assert (!state_q[channel].guard && !status.state[channel].guard);
        end
      end
    end

    // No update for a channel that is not built
    always_comb begin
      if (rst_n && update.valid) assert (32'(update.channel) < NUM_CHANNELS);
    end
  end

  // Property 1 and 2 at the loop: each update writes once, unless its channel stopped
  if (CHECK_LOOP) begin : gen_loop
    logic update_count_q;
    logic update_written;

    always_ff @(posedge clk) begin
      update_count_q <= count.update;
    end

    always_comb begin
      update_written = 1'b0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        update_written |= loop_due[channel] && status.accumulator[channel][ACC_W-1:CODE_FRAC_W]
            != accumulator_q[channel][ACC_W-1:CODE_FRAC_W];
      end
      if (rst_n && started_out_q) assert (update_count_q == update_written);
    end

    for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel
      always_comb begin
        if (rst_n && started_out_q) begin
          if (host_write_q[channel]) begin
            assert (status.accumulator[channel] == {host_value_q, CODE_FRAC_W'(0)});
            assert (gain_strobe[channel]);
          end else if (!loop_due[channel]) begin
            assert (status.accumulator[channel] == accumulator_q[channel]);
          end
        end
      end

      // Property 2: a write by the loop needs the channel tracking since its update
      always_comb begin
        if (rst_n && loop_moved[channel]) assert (loop_due[channel]);
      end
    end
  end

  // Property 1 at the loop: each update writes the accumulator of the specification
  if (CHECK_LOOP_VALUE) begin : gen_loop_value
    logic limit_count_q;
    logic limit_written;

    always_ff @(posedge clk) begin
      limit_count_q <= count.limit;
    end

    always_comb begin
      limit_written = 1'b0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        limit_written |= loop_due[channel] && loop_clamped(
            accumulator_q[channel], update_imbalance_h[LOOP_DELAY-1], global_past_q,
            channel_past_q[channel]);
      end
      if (rst_n && started_out_q) assert (limit_count_q == limit_written);
    end

    for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel
      always_comb begin
        if (rst_n && started_out_q && loop_due[channel]) begin
          assert (status.accumulator[channel] == loop_step(
              accumulator_q[channel], update_imbalance_h[LOOP_DELAY-1], global_past_q,
              channel_past_q[channel]));
        end
      end
    end
  end

  // Property 3 and 4: a loop write stays in its bounds, and codes change only with a strobe
  if (CHECK_CODES) begin : gen_codes
    for (genvar channel = 0; channel < GAIN_CHANNELS; channel++) begin : g_channel
      sum_t old_value;
      sum_t new_value;
      sum_t low;
      sum_t high;

      always_comb begin
        old_value = sum_t'(accumulator_q[channel]);
        new_value = sum_t'(status.accumulator[channel]);
        low = sum_t'({channel_past_q[channel].code_min, CODE_FRAC_W'(0)});
        high = sum_t'({channel_past_q[channel].code_max, CODE_FRAC_W'(0)});
        if (old_value < low) low = old_value;
        if (old_value > high) high = old_value;
        if (rst_n && started_out_q && !host_write_q[channel]) begin
          assert (new_value - old_value <= sum_t'(global_past_q.max_step));
          assert (old_value - new_value <= sum_t'(global_past_q.max_step));
          assert (new_value >= low && new_value <= high);
        end
        if (rst_n && started_out_q) begin
          assert (gain_code[channel*CODE_W+:CODE_W] == gain_code_q[channel*CODE_W+:CODE_W]
              || gain_strobe[channel]);
          assert (gain_code[channel*CODE_W+:CODE_W] == status.accumulator[channel][ACC_W-1:CODE_FRAC_W]);
        end
        if (rst_n && started_out_q && channel >= NUM_CHANNELS) begin
          assert (status.accumulator[channel] == ACC_RESET && !gain_strobe[channel]);
        end
      end
    end
  end

  // Property 5: every selected record is counted once new_value the selection
  if (CHECK_RECORDS) begin : gen_records
    always_comb begin
      if (rst_n) begin
        assert (count.selected == (count.settle_skip || count.out_of_window || count.windowed));
        assert (32'(count.settle_skip) + 32'(count.out_of_window) + 32'(count.windowed) <= 1);
        assert (!count.selected || count.record);
      end
    end
  end

  // Reach an update and the code change it makes
  if (CHECK_COVER) begin : gen_cover
    always_comb cover (rst_n && update.valid);
    always_comb cover (rst_n && started_out_q && |(loop_due & gain_strobe & USED));
  end

endmodule
