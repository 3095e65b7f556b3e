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
  localparam int unsigned GAIN_FRAC_W = 4;
  localparam int unsigned LEVEL_SHIFT = GAIN_FRAC_W + BASE_FRAC_W;
  localparam int unsigned NOISE_LOW_W = BASE_W / 2;
  localparam int unsigned PART_W = PU_K_W + NOISE_LOW_W;
  localparam int unsigned PART_SHIFT = LEVEL_SHIFT - NOISE_LOW_W;
  localparam int unsigned LOW_CARRY_W = PART_W - NOISE_LOW_W;
  localparam int unsigned MARGIN_W = PART_W + 2;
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
  // The compare reads only the part of the low product at or above 2^12
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PART_W-1:0] low_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic two_valid_q;
  logic two_warmup_q;
  slk_tick_t two_tick_q;
  logic signed [SHAPE_W-1:0] two_shape_q;
  logic [PART_W-1:0] two_high_product_q;
  logic [LOW_CARRY_W-1:0] two_low_carry_q;

  // Compare terms
  logic [MARGIN_W-1:0] shape_scaled;
  logic [MARGIN_W-1:0] high_term;
  logic [MARGIN_W-1:0] low_term;
  logic [MARGIN_W-1:0] above_sum;
  logic [MARGIN_W-2:0] above_carry;
  logic [MARGIN_W-1:0] above_margin;
  logic [MARGIN_W-1:0] below_sum;
  logic [MARGIN_W-2:0] below_carry;
  logic [MARGIN_W-1:0] below_margin;
  logic shape_two_up;
  logic shape_two_down;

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
  assign unused_fields = ^{samples.bad, samples.baseline, samples.settled,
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

  // Form the smoothed second difference and scale each noise half by the gain
  always_comb begin
    shape = SHAPE_W'(step_q) - SHAPE_W'(step_history_q[one_smooth_index_q]);
    low_product = PART_W'(one_gain_q) * PART_W'(one_noise_q[NOISE_LOW_W-1:0]);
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
    two_tick_q <= one_tick_q;
    two_shape_q <= shape;
    two_high_product_q <= PART_W'(one_gain_q) * PART_W'(one_noise_q[BASE_W-1:NOISE_LOW_W]);
    two_low_carry_q <= low_product[PART_W-1:NOISE_LOW_W];
  end

  // Compare the shape with the hysteresis h = max(1, floor(P / 2^14))
  // With P = H 2^12 + L and C = floor(L / 2^12), shape > h exactly when shape >= 2 and
  // 4 shape > H + C, and shape < -h exactly when shape <= -2 and 4 shape + H + C < 0. Each test
  // is one carry-save step and one carry-propagate add.
  always_comb begin
    shape_scaled = MARGIN_W'(two_shape_q) << PART_SHIFT;
    high_term = MARGIN_W'(two_high_product_q);
    low_term = MARGIN_W'(two_low_carry_q);
    above_sum = shape_scaled ^ ~high_term ^ ~low_term;
    above_carry = (shape_scaled[MARGIN_W-2:0] & ~high_term[MARGIN_W-2:0])
        | (shape_scaled[MARGIN_W-2:0] & ~low_term[MARGIN_W-2:0])
        | (~high_term[MARGIN_W-2:0] & ~low_term[MARGIN_W-2:0]);
    above_margin = above_sum + {above_carry, 1'b1};
    below_sum = shape_scaled ^ high_term ^ low_term;
    below_carry = (shape_scaled[MARGIN_W-2:0] & high_term[MARGIN_W-2:0])
        | (shape_scaled[MARGIN_W-2:0] & low_term[MARGIN_W-2:0])
        | (high_term[MARGIN_W-2:0] & low_term[MARGIN_W-2:0]);
    below_margin = below_sum + {below_carry, 1'b0};
    shape_two_up = !two_shape_q[SHAPE_W-1] && two_shape_q[SHAPE_W-2:1] != '0;
    shape_two_down = two_shape_q[SHAPE_W-1] && two_shape_q != '1;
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
    three_high_q <= shape_two_up && !above_margin[MARGIN_W-1];
    three_low_q <= shape_two_down && below_margin[MARGIN_W-1];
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
