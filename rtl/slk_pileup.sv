// Pile-up detector

module slk_pileup
  import slk_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
          slk_sample_if.sink                samples,
    input logic              [SMOOTH_W-1:0] pu_smooth,
    input logic              [  PU_K_W-1:0] pu_k,
          slk_mark_if.source                marks
);

  localparam int unsigned NOISE_TAP = HYSTERESIS_LAG - L_BASE;
  localparam int unsigned SMOOTH_INDEX_W = $clog2(SMOOTH_MAX);
  localparam int unsigned STEP_W = SAMPLE_W + 1;
  localparam int unsigned SHAPE_W = SAMPLE_W + 2;
  localparam int unsigned PRODUCT_W = PU_K_W + BASE_W;
  localparam int unsigned GAIN_FRAC_W = 4;
  localparam int unsigned LEVEL_SHIFT = GAIN_FRAC_W + BASE_FRAC_W;
  localparam int unsigned LEVEL_W = PRODUCT_W - LEVEL_SHIFT;
  localparam int unsigned COMPARE_W = LEVEL_W + 1;
  localparam int unsigned RUN_W = $clog2(PU_QUIET_RUN);
  localparam int unsigned AGE_W = $clog2(MARK_SPAN_MAX + 1) + 1;
  localparam logic [RUN_W-1:0] RUN_LAST = RUN_W'(PU_QUIET_RUN - 1);
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam logic [AGE_W-1:0] AGE_MARK = AGE_W'(MARK_SPAN_MAX);

  typedef enum logic [1:0] {
    IDLE    = 2'd0,
    RISING  = 2'd1,
    FALLING = 2'd2,
    TAIL    = 2'd3
  } slk_pileup_state_e;

  // Local configuration
  logic [SMOOTH_W-1:0] smooth_q;
  logic [PU_K_W-1:0] gain_q;
  logic [SMOOTH_W-1:0] smooth;
  logic [PU_K_W-1:0] gain;

  // First differences and delayed noise
  logic [SAMPLE_W-1:0] previous_sample_q;
  logic signed [STEP_W-1:0] step_q;
  logic signed [STEP_W-1:0] step_history_q[SMOOTH_MAX];
  logic [BASE_W-1:0] noise_history_q[NOISE_TAP];
  logic one_valid_q;
  logic one_warmup_q;
  slk_tick_t one_tick_q;
  logic [SMOOTH_INDEX_W-1:0] one_smooth_index_q;
  logic [PU_K_W-1:0] one_gain_q;
  logic [BASE_W-1:0] one_noise_q;

  // Shape and hysteresis
  logic signed [SHAPE_W-1:0] shape;
  logic [LEVEL_W-1:0] scaled;
  logic two_valid_q;
  logic two_warmup_q;
  slk_tick_t two_tick_q;
  logic signed [SHAPE_W-1:0] two_shape_q;
  logic [LEVEL_W-1:0] two_scaled_q;
  logic [LEVEL_W-1:0] level;
  logic signed [COMPARE_W-1:0] level_minus_shape;
  logic signed [COMPARE_W-1:0] level_plus_shape;

  // Comparisons
  logic three_valid_q;
  logic three_warmup_q;
  slk_tick_t three_tick_q;
  logic three_high_q;
  logic three_low_q;
  logic three_positive_q;

  // State machine
  slk_pileup_state_e state_q;
  slk_pileup_state_e state_next;
  logic [RUN_W-1:0] quiet_q;
  logic [RUN_W-1:0] quiet_next;
  logic positive_q;
  slk_tick_t start_tick_q;
  logic [AGE_W-1:0] start_age_q;
  logic excursion_start;
  slk_tick_t start_tick;
  logic [AGE_W-1:0] start_age;
  logic quiet;
  logic mark;
  slk_tick_t mark_onset;
  logic mark_valid_q;
  slk_tick_t mark_onset_q;

  // The detector reads only the sample, its noise and its timing
  logic unused_fields;
  assign unused_fields = ^{samples.bad, samples.now, samples.baseline, samples.settled,
                           samples.fault, samples.enabled, samples.arm_allowed};

  // Take the new settings with the first sample they govern
  always_comb begin
    smooth = samples.applied ? pu_smooth : smooth_q;
    gain   = samples.applied ? pu_k : gain_q;
  end

  // Hold the registers' values until the first sample is seen
  always_ff @(posedge clk) begin
    if (!samples.valid || samples.applied) begin
      smooth_q <= pu_smooth;
      gain_q   <= pu_k;
    end
  end

  // Difference the samples and delay the noise
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      previous_sample_q <= '0;
      step_q <= '0;
      for (int index = 0; index < SMOOTH_MAX; index++) begin
        step_history_q[index] <= '0;
      end
      for (int index = 0; index < NOISE_TAP; index++) begin
        noise_history_q[index] <= '0;
      end
    end else if (samples.valid) begin
      previous_sample_q <= samples.sample;
      step_q <= signed'(STEP_W'(samples.sample)) - signed'(STEP_W'(previous_sample_q));
      step_history_q[0] <= step_q;
      for (int index = 1; index < SMOOTH_MAX; index++) begin
        step_history_q[index] <= step_history_q[index-1];
      end
      noise_history_q[0] <= samples.noise;
      for (int index = 1; index < NOISE_TAP; index++) begin
        noise_history_q[index] <= noise_history_q[index-1];
      end
    end
  end

  // Pick the gain and the noise of sample t - 16
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      one_valid_q <= 1'b0;
    end else begin
      one_valid_q <= samples.valid;
    end
  end

  always_ff @(posedge clk) begin
    one_warmup_q <= samples.warmup;
    one_tick_q <= samples.tick;
    one_smooth_index_q <= SMOOTH_INDEX_W'(smooth - SMOOTH_W'(1));
    one_gain_q <= gain;
    one_noise_q <= noise_history_q[NOISE_TAP-1];
  end

  // Form the smoothed second difference and scale the noise by the gain
  always_comb begin
    shape  = SHAPE_W'(step_q) - SHAPE_W'(step_history_q[one_smooth_index_q]);
    scaled = LEVEL_W'((PRODUCT_W'(one_gain_q) * PRODUCT_W'(one_noise_q)) >> LEVEL_SHIFT);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      two_valid_q <= 1'b0;
    end else begin
      two_valid_q <= one_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    two_warmup_q <= one_warmup_q;
    two_tick_q   <= one_tick_q;
    two_shape_q  <= shape;
    two_scaled_q <= scaled;
  end

  // Compare the shape with the hysteresis, at least 1
  // Raising a zero level to 1 only sets its lowest bit, so the floor is an OR ahead of the adds.
  always_comb begin
    level = {two_scaled_q[LEVEL_W-1:1], two_scaled_q[0] || two_scaled_q == '0};
    level_minus_shape = signed'({1'b0, level}) - COMPARE_W'(two_shape_q);
    level_plus_shape = signed'({1'b0, level}) + COMPARE_W'(two_shape_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      three_valid_q <= 1'b0;
    end else begin
      three_valid_q <= two_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    three_warmup_q <= two_warmup_q;
    three_tick_q <= two_tick_q;
    three_high_q <= level_minus_shape[COMPARE_W-1];
    three_low_q <= level_plus_shape[COMPARE_W-1];
    three_positive_q <= !two_shape_q[SHAPE_W-1] && two_shape_q != '0;
  end

  // Follow the latest positive excursion
  always_comb begin
    excursion_start = three_positive_q && !positive_q;
    start_tick = excursion_start ? three_tick_q : start_tick_q;
    if (excursion_start) begin
      start_age = '0;
    end else begin
      start_age = (start_age_q == AGE_MAX) ? start_age_q : start_age_q + AGE_W'(1);
    end
  end

  // Step through the lobes of the shape
  always_comb begin
    quiet = !three_high_q && !three_low_q;
    mark_onset = (start_age <= AGE_MARK) ? start_tick : three_tick_q - TICK_W'(MARK_SPAN_MAX);
    state_next = state_q;
    quiet_next = '0;
    mark = 1'b0;
    if (three_warmup_q) begin
      state_next = IDLE;
    end else if (state_q != IDLE && quiet) begin
      if (quiet_q == RUN_LAST) begin
        state_next = IDLE;
      end else begin
        quiet_next = quiet_q + RUN_W'(1);
      end
    end else begin
      case (state_q)
        IDLE: begin
          if (three_high_q) begin
            state_next = RISING;
          end
        end
        RISING: begin
          if (three_low_q) begin
            state_next = FALLING;
          end
        end
        FALLING: begin
          if (three_high_q) begin
            state_next = TAIL;
          end
        end
        default: begin
          if (three_low_q) begin
            state_next = FALLING;
            mark = 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= IDLE;
      quiet_q <= '0;
      positive_q <= 1'b0;
      start_tick_q <= '0;
      start_age_q <= AGE_MAX;
      mark_valid_q <= 1'b0;
      mark_onset_q <= '0;
    end else begin
      mark_valid_q <= 1'b0;
      if (three_valid_q) begin
        state_q <= state_next;
        quiet_q <= quiet_next;
        positive_q <= three_positive_q;
        start_tick_q <= start_tick;
        start_age_q <= start_age;
        mark_valid_q <= mark;
        mark_onset_q <= mark_onset;
      end
    end
  end

  assign marks.valid = mark_valid_q;
  assign marks.onset = mark_onset_q;

endmodule
