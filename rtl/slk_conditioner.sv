// Input conditioner

module slk_conditioner
  import slk_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                [SAMPLE_W-1:0] adc_data,
    input  logic                               adc_valid,
    input  logic                               adc_over_range,
    input  logic                               enable,
    input  logic                               run,
    input  logic                               apply_pending,
    input  logic                               applied,
    input  logic                               drained,
    input  logic                               polarity,
    input  logic                [         3:0] baseline_shift,
    input  logic                [SAMPLE_W-1:0] baseline_window,
    input  logic                [        15:0] excursion_time,
    input  logic                [SAMPLE_W-1:0] stuck_clear_low,
    input  logic                [SAMPLE_W-1:0] stuck_clear_high,
           slk_activity_if.sink                activity,
           slk_sample_if.source                samples,
    output logic                [  BASE_W-1:0] baseline,
    output logic                [  BASE_W-1:0] noise,
    output logic                [SAMPLE_W-1:0] stuck_low,
    output logic                [SAMPLE_W-1:0] stuck_high,
    output logic                               excursion,
    output logic                               warmup,
    output logic                               settled,
    output logic                               over_range,
    output logic                               missing
);

  localparam int unsigned WARMUP_COUNT_W = $clog2(WARMUP_CLOCKS);
  localparam logic [WARMUP_COUNT_W-1:0] WARMUP_LAST = WARMUP_COUNT_W'(WARMUP_CLOCKS - 1);
  localparam logic [SAMPLE_W-1:0] CODE_MAX = '1;
  localparam logic [BASE_W-1:0] NOISE_MAX = '1;
  localparam int unsigned NOISE_SUM_W = BASE_W + 1;
  localparam int unsigned NOISE_FRACTION_LOG2 = 2;

  // Carry the settings with every sample to the tracker. Two apply copies can come closer
  // together than this pipeline is deep, so a copy loaded at the applied marker could be stale.
  typedef struct packed {
    logic                        warmup_seed;
    logic                        noise_clear;
    logic [SAMPLE_W-1:0] sample;
    logic [3:0]                  shift;
    logic [SAMPLE_W-1:0]         window;
    logic [15:0]                 excursion_time;
  } slk_baseline_carry_t;

  // Input register
  logic                                     in_valid_q;
  logic                [      SAMPLE_W-1:0] in_code_q;
  logic                                     in_code_valid_q;
  logic                                     in_over_range_q;
  logic                [      SAMPLE_W-1:0] in_sample_q;
  slk_tick_t                                in_tick_q;
  logic                                     in_enable_q;
  logic                                     in_restart_q;
  logic                                     in_run_q;
  logic                                     in_apply_pending_q;
  logic                                     in_applied_q;
  logic                                     in_polarity_q;
  logic                [               3:0] in_shift_q;
  logic                [      SAMPLE_W-1:0] in_window_q;
  logic                [              15:0] in_excursion_time_q;
  slk_tick_t                                tick_q;

  // Warm-up and bad samples
  logic                                     polarity_previous_q;
  logic                [WARMUP_COUNT_W-1:0] warmup_count_q;
  logic                                     seed_pending_q;
  logic                                     noise_clear_pending_q;
  logic                                     restart;
  logic                                     warmup_start;
  logic                                     in_warmup;
  logic                                     warmup_seed;
  logic                                     noise_clear;
  logic                                     sample_over_range;
  logic                                     sample_missing;
  logic                                     sample_enabled;
  logic                [   NOISE_SUM_W-1:0] noise_sum;
  logic                [        BASE_W-1:0] noise_estimate;

  // Beat register
  logic                                     beat_valid_q;
  logic                [      SAMPLE_W-1:0] beat_sample_q;
  logic                                     beat_bad_q;
  slk_tick_t                                beat_tick_q;
  logic                                     beat_warmup_q;
  logic                [        BASE_W-1:0] beat_baseline_q;
  logic                [        BASE_W-1:0] beat_noise_q;
  logic                                     beat_settled_q;
  logic                                     beat_fault_q;
  logic                                     beat_enabled_q;
  logic                                     beat_arm_allowed_q;
  logic                                     beat_applied_q;
  logic                                     beat_restart_q;
  logic                                     over_range_q;
  logic                                     missing_q;

  // Baseline tracker feed
  logic                                     evaluate;
  slk_baseline_carry_t                      carry_in;
  logic                                     evaluate_q            [L_BUSY+1];
  slk_baseline_carry_t                      carry_q               [L_BUSY+1];
  logic                                     tracker_busy;
  logic                [        BASE_W-1:0] tracker_baseline;
  logic                [        BASE_W-1:0] tracker_accumulator;
  logic                                     tracker_settled;

  // Stuck-bit monitor
  logic                [      SAMPLE_W-1:0] stuck_low_q;
  logic                [      SAMPLE_W-1:0] stuck_high_q;

  // Count clocks since reset. The event processor rebuilds time stamps from its own copy of
  // this count, so it must never be held or gated.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_q <= '0;
    end else begin
      tick_q <= tick_q + TICK_W'(1);
    end
  end

  // Register the lane with its polarity and the controls of the same clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_sample_q <= '0;
      in_enable_q <= 1'b0;
      in_restart_q <= 1'b0;
      in_run_q <= 1'b0;
      in_apply_pending_q <= 1'b0;
      in_applied_q <= 1'b0;
      in_polarity_q <= 1'b0;
    end else begin
      in_valid_q <= 1'b1;
      if (adc_valid) begin
        in_sample_q <= adc_data ^ {SAMPLE_W{polarity}};
      end else if (enable && !in_enable_q) begin
        in_sample_q <= '0;
      end
      in_enable_q <= enable;
      in_restart_q <= enable && !in_enable_q;
      in_run_q <= run;
      in_apply_pending_q <= apply_pending;
      in_applied_q <= applied;
      in_polarity_q <= polarity;
    end
  end

  always_ff @(posedge clk) begin
    in_code_q <= adc_data;
    in_code_valid_q <= adc_valid;
    in_over_range_q <= adc_over_range;
    in_tick_q <= tick_q;
    in_shift_q <= baseline_shift;
    in_window_q <= baseline_window;
    in_excursion_time_q <= excursion_time;
  end

  // Classify the sample and follow the warm-up
  always_comb begin
    sample_over_range = in_code_valid_q
        && (in_over_range_q || in_code_q == '0 || in_code_q == CODE_MAX);
    sample_missing = !in_code_valid_q;
    sample_enabled = in_enable_q && in_run_q;
    restart = in_valid_q && in_restart_q;
    warmup_start = in_valid_q && in_enable_q
        && (in_restart_q || in_polarity_q != polarity_previous_q);
    in_warmup = in_enable_q && (warmup_start || warmup_count_q != '0);
    warmup_seed = in_valid_q && in_enable_q && (warmup_start || seed_pending_q) && !in_tick_q[0];
    noise_clear = warmup_seed && (restart || noise_clear_pending_q);
  end

  // An off channel has no warm-up, so a polarity change while off starts none
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      polarity_previous_q <= 1'b0;
      warmup_count_q <= '0;
      seed_pending_q <= 1'b0;
      noise_clear_pending_q <= 1'b0;
    end else if (in_valid_q) begin
      polarity_previous_q <= in_polarity_q;
      if (warmup_start) begin
        warmup_count_q <= WARMUP_LAST;
      end else if (!in_enable_q) begin
        warmup_count_q <= '0;
      end else if (warmup_count_q != '0) begin
        warmup_count_q <= warmup_count_q - WARMUP_COUNT_W'(1);
      end
      seed_pending_q <= in_enable_q && (warmup_start || seed_pending_q) && in_tick_q[0];
      noise_clear_pending_q <= in_enable_q && (restart || noise_clear_pending_q) && in_tick_q[0];
    end
  end

  // Scale the noise accumulator, saturating at the field width
  always_comb begin
    noise_sum = NOISE_SUM_W'(tracker_accumulator)
        + NOISE_SUM_W'(tracker_accumulator >> NOISE_FRACTION_LOG2);
    noise_estimate = noise_sum[BASE_W] ? NOISE_MAX : noise_sum[BASE_W-1:0];
  end

  // Send one beat per sample while the channel is on or still drains. The beat of
  // an enable clock carries the applied marker, so that every unit reloads its
  // settings even if the copy was made while the beats were stopped.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_warmup_q <= 1'b0;
      beat_enabled_q <= 1'b0;
      beat_arm_allowed_q <= 1'b0;
      beat_applied_q <= 1'b0;
      beat_restart_q <= 1'b0;
      over_range_q <= 1'b0;
      missing_q <= 1'b0;
    end else begin
      beat_valid_q <= in_valid_q && (in_enable_q || !drained);
      beat_warmup_q <= in_valid_q && in_warmup;
      beat_enabled_q <= in_valid_q && sample_enabled;
      beat_arm_allowed_q <= in_valid_q && sample_enabled && !in_apply_pending_q;
      beat_applied_q <= in_valid_q && (in_applied_q || in_restart_q);
      beat_restart_q <= restart;
      over_range_q <= in_valid_q && sample_enabled && sample_over_range;
      missing_q <= in_valid_q && sample_enabled && sample_missing;
    end
  end

  always_ff @(posedge clk) begin
    beat_sample_q <= in_sample_q;
    beat_bad_q <= sample_over_range || sample_missing;
    beat_tick_q <= in_tick_q;
    beat_baseline_q <= tracker_baseline;
    beat_noise_q <= noise_estimate;
    beat_settled_q <= tracker_settled;
    beat_fault_q <= (stuck_low_q | stuck_high_q) != '0;
  end

  // Carry the sample to the clock of its busy bit
  always_comb begin
    evaluate = in_valid_q && in_enable_q && !in_tick_q[0];
    carry_in.warmup_seed = warmup_seed;
    carry_in.noise_clear = noise_clear;
    carry_in.sample = in_sample_q;
    carry_in.shift = in_shift_q;
    carry_in.window = in_window_q;
    carry_in.excursion_time = in_excursion_time_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage <= L_BUSY; stage++) begin
        evaluate_q[stage] <= 1'b0;
      end
    end else begin
      evaluate_q[0] <= evaluate;
      for (int stage = 1; stage <= L_BUSY; stage++) begin
        evaluate_q[stage] <= evaluate_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    carry_q[0] <= carry_in;
    for (int stage = 1; stage <= L_BUSY; stage++) begin
      carry_q[stage] <= carry_q[stage-1];
    end
  end

  assign tracker_busy = activity.valid && activity.busy;

  // The tracker reads only the busy bit of the activity beat
  logic unused_activity;
  assign unused_activity = ^{activity.tick, activity.armed, activity.holdoff, activity.active};

  // Track baseline and noise on evaluated samples
  slk_baseline u_baseline (
      .clk(clk),
      .rst_n(rst_n),
      .evaluate(evaluate_q[L_BUSY]),
      .warmup_seed(carry_q[L_BUSY].warmup_seed),
      .noise_clear(carry_q[L_BUSY].noise_clear),
      .busy(tracker_busy),
      .sample(carry_q[L_BUSY].sample),
      .shift(carry_q[L_BUSY].shift),
      .window(carry_q[L_BUSY].window),
      .excursion_time(carry_q[L_BUSY].excursion_time),
      .baseline(tracker_baseline),
      .accumulator(tracker_accumulator),
      .settled(tracker_settled),
      .excursion(excursion)
  );

  // Watch the raw code for stuck bits
  slk_stuck_monitor u_stuck_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .sample_valid(in_valid_q && in_enable_q),
      .restart(restart),
      .code(in_code_q),
      .code_valid(in_code_valid_q),
      .clear_low(stuck_clear_low),
      .clear_high(stuck_clear_high),
      .stuck_low(stuck_low_q),
      .stuck_high(stuck_high_q)
  );

  // Drive the beat and the status
  assign samples.valid = beat_valid_q;
  assign samples.sample = beat_sample_q;
  assign samples.bad = beat_bad_q;
  assign samples.tick = beat_tick_q;
  assign samples.warmup = beat_warmup_q;
  assign samples.baseline = beat_baseline_q;
  assign samples.noise = beat_noise_q;
  assign samples.settled = beat_settled_q;
  assign samples.fault = beat_fault_q;
  assign samples.enabled = beat_enabled_q;
  assign samples.arm_allowed = beat_arm_allowed_q;
  assign samples.applied = beat_applied_q;
  assign samples.restart = beat_restart_q;

  assign baseline = beat_baseline_q;
  assign noise = beat_noise_q;
  assign stuck_low = stuck_low_q;
  assign stuck_high = stuck_high_q;
  assign warmup = beat_warmup_q;
  assign settled = beat_settled_q;
  assign over_range = over_range_q;
  assign missing = missing_q;

endmodule
