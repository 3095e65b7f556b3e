// Baseline, noise and excursion tracker

module slk_baseline
  import slk_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                evaluate,
    input  logic                warmup_seed,
    input  logic                noise_clear,
    input  logic                busy,
    input  logic [SAMPLE_W-1:0] sample,
    input  logic [         3:0] shift,
    input  logic [SAMPLE_W-1:0] window,
    input  logic [        15:0] excursion_time,
    output logic [  BASE_W-1:0] baseline,
    output logic [  BASE_W-1:0] accumulator,
    output logic                settled,
    output logic                excursion
);

  localparam int unsigned RUN_W = $clog2(IN_WINDOW_RUN + 1);
  localparam int unsigned TIME_FIELD_W = 16;
  localparam int unsigned BOUND_W = SAMPLE_W + 2;
  localparam int unsigned DIFF_W = BASE_W + 1;
  localparam int unsigned COMPARE_W = BOUND_W + BASE_FRAC_W;
  localparam int unsigned NOISE_STEP_W = BASE_W - NOISE_SHIFT;
  localparam int unsigned SHIFT_AMOUNT_W = 5;
  localparam int unsigned CUT_W = 16;
  localparam int unsigned CUT_SUM_W = CUT_W + 2;
  localparam logic [SETTLE_W-1:0] SETTLE_MAX = '1;
  localparam logic [EXCURSION_W-1:0] EXCURSION_MAX = '1;
  localparam logic [RUN_W-1:0] RUN_FULL = RUN_W'(IN_WINDOW_RUN);

  // Tracker state
  logic [BASE_W-1:0] baseline_q;
  logic [BASE_W-1:0] accumulator_q;
  logic [SETTLE_W-1:0] settle_q;
  logic [EXCURSION_W-1:0] excursion_q;
  logic [RUN_W-1:0] run_q;
  logic settled_q;
  logic [TIME_FIELD_W-1:0] time_q;
  logic excursion_flag_q;

  // First update clock
  logic one_evaluate_q;
  logic one_seed_q;
  logic one_noise_clear_q;
  logic one_busy_q;
  logic [SAMPLE_W-1:0] one_sample_q;
  logic [BOUND_W-1:0] one_upper_q;
  logic signed [BOUND_W-1:0] one_lower_q;
  logic [3:0] one_shift_q;
  logic [TIME_FIELD_W-1:0] one_time_q;
  logic [BASE_W-1:0] one_level_high_q;
  logic [CUT_W-1:0] one_cut_mask_q;
  logic signed [CUT_SUM_W-1:0] one_cut_floor_q;
  logic signed [CUT_SUM_W-1:0] one_cut_ceiling_q;

  logic [BASE_W-1:0] sample_level;
  logic [CUT_W-1:0] cut_unit;
  logic [CUT_W-1:0] cut_mask;
  logic [CUT_W-1:0] cut_half;
  logic [CUT_W-1:0] level_low;

  logic [BASE_W-1:0] level;
  // The noise update reads only floor(|D| / 256), so the low difference bits go unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DIFF_W-1:0] level_minus_base;
  logic [BASE_W-1:0] base_minus_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NOISE_STEP_W-1:0] noise_step;
  logic above;
  logic below;
  logic [CUT_W-1:0] base_low;
  logic round_down;
  logic round_up;
  logic [BASE_W-1:0] accumulator_decayed;
  logic [SETTLE_W-1:0] settle_next;
  logic [EXCURSION_W-1:0] excursion_next;
  logic [RUN_W-1:0] run_next;
  logic reseed_request;
  logic [SHIFT_AMOUNT_W-1:0] settle_shift;

  // Second update clock
  logic two_evaluate_q;
  logic two_seed_q;
  logic two_noise_clear_q;
  logic two_busy_q;
  logic two_inside_q;
  logic [SAMPLE_W-1:0] two_sample_q;
  logic [BASE_W-1:0] two_level_high_q;
  logic [BASE_W-1:0] two_base_high_q;
  logic two_round_down_q;
  logic two_round_up_q;
  logic [BASE_W-1:0] step_sum;
  logic [BASE_W-2:0] step_carry;
  logic [BASE_W-1:0] baseline_next;
  logic [BASE_W-1:0] two_accumulator_decayed_q;
  logic [NOISE_STEP_W-1:0] two_noise_step_q;
  logic [SETTLE_W-1:0] two_settle_next_q;
  logic [EXCURSION_W-1:0] two_excursion_next_q;
  logic [RUN_W-1:0] two_run_next_q;
  logic two_settled_next_q;
  logic two_settled_keep_q;
  logic [TIME_FIELD_W-1:0] two_time_q;

  // Split the scaled sample at the cut of the shift
  always_comb begin
    sample_level = {sample, BASE_FRAC_W'(0)};
    cut_unit = CUT_W'(1) << shift;
    cut_mask = ~(CUT_W'('1) << shift);
    cut_half = cut_unit >> 1;
    level_low = sample_level[CUT_W-1:0] & cut_mask;
  end

  // Precompute the window bounds and the scaled sample
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      one_evaluate_q <= 1'b0;
    end else begin
      one_evaluate_q <= evaluate;
    end
  end

  always_ff @(posedge clk) begin
    one_seed_q <= warmup_seed;
    one_noise_clear_q <= noise_clear;
    one_busy_q <= busy;
    one_sample_q <= sample;
    one_upper_q <= BOUND_W'(sample) + BOUND_W'(window);
    one_lower_q <= signed'(BOUND_W'(sample)) - signed'(BOUND_W'(window));
    one_shift_q <= shift;
    one_time_q <= excursion_time;
    one_level_high_q <= sample_level >> shift;
    one_cut_mask_q <= cut_mask;
    one_cut_floor_q <= CUT_SUM_W'(level_low) + CUT_SUM_W'(cut_half);
    one_cut_ceiling_q <= (shift == '0) ? '1 : CUT_SUM_W'(level_low) - CUT_SUM_W'(cut_half);
  end

  // Compare against the window and decay the state
  always_comb begin
    level = {one_sample_q, BASE_FRAC_W'(0)};
    level_minus_base = DIFF_W'(level) - DIFF_W'(baseline_q);
    base_minus_level = baseline_q - level;
    noise_step = level_minus_base[DIFF_W-1] ? base_minus_level[BASE_W-1:NOISE_SHIFT]
                                            : level_minus_base[BASE_W-1:NOISE_SHIFT];
    above = COMPARE_W'(baseline_q) > {one_upper_q, BASE_FRAC_W'(0)};
    below = !one_lower_q[BOUND_W-1] && COMPARE_W'(baseline_q) < {one_lower_q, BASE_FRAC_W'(0)};
    // Round the step from the bits below the cut
    base_low = baseline_q[CUT_W-1:0] & one_cut_mask_q;
    round_down = one_cut_floor_q < signed'(CUT_SUM_W'(base_low));
    round_up = one_cut_ceiling_q >= signed'(CUT_SUM_W'(base_low));
    accumulator_decayed = accumulator_q - (accumulator_q >> NOISE_SHIFT);
    settle_next = (settle_q == SETTLE_MAX) ? settle_q : settle_q + SETTLE_W'(1);
    excursion_next = (excursion_q == EXCURSION_MAX) ? excursion_q : excursion_q + EXCURSION_W'(1);
    run_next = (run_q == RUN_FULL) ? run_q : run_q + RUN_W'(1);
    reseed_request = (one_time_q != '0)
        && excursion_q >= EXCURSION_W'({one_time_q, RESEED_FACTOR_LOG2'(0)});
    settle_shift = SHIFT_AMOUNT_W'(one_shift_q) + SHIFT_AMOUNT_W'(2);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      two_evaluate_q <= 1'b0;
    end else begin
      two_evaluate_q <= one_evaluate_q;
    end
  end

  always_ff @(posedge clk) begin
    two_seed_q <= one_seed_q || (!one_busy_q && reseed_request);
    two_noise_clear_q <= one_noise_clear_q;
    two_busy_q <= one_busy_q;
    two_inside_q <= !above && !below;
    two_sample_q <= one_sample_q;
    two_level_high_q <= one_level_high_q;
    two_base_high_q <= baseline_q >> one_shift_q;
    two_round_down_q <= round_down;
    two_round_up_q <= round_up;
    two_accumulator_decayed_q <= accumulator_decayed;
    two_noise_step_q <= noise_step;
    two_settle_next_q <= settle_next;
    two_excursion_next_q <= excursion_next;
    two_run_next_q <= run_next;
    two_settled_next_q <= (settle_next >> settle_shift) != '0;
    two_settled_keep_q <= (settle_q >> settle_shift) != '0;
    two_time_q <= one_time_q;
  end

  // Add the step to the baseline in carry-save form with one carry-propagate add
  always_comb begin
    step_sum = baseline_q ^ two_level_high_q ^ ~two_base_high_q;
    step_carry = (baseline_q[BASE_W-2:0] & two_level_high_q[BASE_W-2:0])
        | (baseline_q[BASE_W-2:0] & ~two_base_high_q[BASE_W-2:0])
        | (two_level_high_q[BASE_W-2:0] & ~two_base_high_q[BASE_W-2:0]);
    baseline_next = step_sum + {step_carry, !two_round_down_q} + BASE_W'(two_round_up_q);
  end

  // Apply the update of an evaluated sample
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      baseline_q <= '0;
      accumulator_q <= '0;
      settle_q <= '0;
      excursion_q <= '0;
      run_q <= '0;
      settled_q <= 1'b0;
      time_q <= '0;
    end else if (two_evaluate_q) begin
      time_q <= two_time_q;
      if (two_seed_q) begin
        if (two_noise_clear_q) begin
          accumulator_q <= '0;
        end
        baseline_q <= {two_sample_q, BASE_FRAC_W'(0)};
        settle_q <= '0;
        excursion_q <= '0;
        run_q <= '0;
        settled_q <= 1'b0;
      end else if (two_busy_q) begin
        settled_q <= two_settled_keep_q;
      end else if (two_inside_q) begin
        baseline_q <= baseline_next;
        accumulator_q <= two_accumulator_decayed_q + BASE_W'(two_noise_step_q);
        settle_q <= two_settle_next_q;
        run_q <= two_run_next_q;
        if (two_run_next_q == RUN_FULL) begin
          excursion_q <= '0;
        end
        settled_q <= two_settled_next_q;
      end else begin
        run_q <= '0;
        excursion_q <= two_excursion_next_q;
        settled_q <= two_settled_keep_q;
      end
    end
  end

  // Show an excursion while the timer is at or past its limit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      excursion_flag_q <= 1'b0;
    end else begin
      excursion_flag_q <= (time_q != '0) && excursion_q >= EXCURSION_W'(time_q);
    end
  end

  assign baseline = baseline_q;
  assign accumulator = accumulator_q;
  assign settled = settled_q;
  assign excursion = excursion_flag_q;

endmodule
