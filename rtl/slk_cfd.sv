// Trigger front end

module slk_cfd
  import slk_pkg::*;
#(
    localparam int unsigned LEVEL_W  = SAMPLE_W + CFD_FRACTION_W + 1,
    localparam int unsigned WEIGHT_W = CFD_FRACTION_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Sample beat
    input logic                in_valid,
    input logic                in_applied,
    input logic [SAMPLE_W-1:0] in_sample,

    // Active configuration
    input logic [      SAMPLE_W-1:0] threshold,
    input logic [        RISE_W-1:0] rise,
    input logic [   CFD_DELAY_W-1:0] cfd_delay,
    input logic [CFD_FRACTION_W-1:0] cfd_fraction,

    // CFD level of the arm in progress
    input logic [LEVEL_W-1:0] level_latched,

    // Results, three clocks after the beat
    output logic                      out_rise_ok,
    output logic signed [  CFD_W-1:0] out_cfd,
    output logic        [LEVEL_W-1:0] out_level,
    output logic                      out_above_own,
    output logic                      out_above_previous,
    output logic                      out_above_latched
);

  localparam int unsigned TAPS = 1 << RISE_W;
  localparam int unsigned PRODUCT_W = SAMPLE_W + CFD_FRACTION_W;
  localparam int unsigned RISE_DIFF_W = SAMPLE_W + 1;
  localparam int unsigned BASE_LOW_W = SAMPLE_W / 2;
  localparam int unsigned BASE_HIGH_W = SAMPLE_W - BASE_LOW_W;
  localparam int unsigned PART_W = WEIGHT_W + BASE_HIGH_W;
  localparam int unsigned COMPARE_W = CFD_W + 1;
  localparam logic [WEIGHT_W-1:0] FULL_SCALE = WEIGHT_W'(1 << CFD_FRACTION_W);

  // Keep a local configuration copy
  logic [        RISE_W-1:0] rise_q;
  logic [   CFD_DELAY_W-1:0] cfd_delay_q;
  logic [CFD_FRACTION_W-1:0] cfd_fraction_q;
  logic [      WEIGHT_W-1:0] weight_q;
  logic [      SAMPLE_W-1:0] threshold_q;
  logic [        RISE_W-1:0] rise_now;
  logic [   CFD_DELAY_W-1:0] cfd_delay_now;
  logic [CFD_FRACTION_W-1:0] cfd_fraction_now;

  // The first stage works on the beat itself, so the beat that carries the
  // applied marker takes the new fields straight from the ports.
  always_comb begin
    rise_now = in_applied ? rise : rise_q;
    cfd_delay_now = in_applied ? cfd_delay : cfd_delay_q;
    cfd_fraction_now = in_applied ? cfd_fraction : cfd_fraction_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rise_q <= '0;
      cfd_delay_q <= '0;
      cfd_fraction_q <= '0;
      weight_q <= '0;
      threshold_q <= '0;
    end else if (in_valid && in_applied) begin
      rise_q <= rise;
      cfd_delay_q <= cfd_delay;
      cfd_fraction_q <= cfd_fraction;
      weight_q <= FULL_SCALE - WEIGHT_W'(cfd_fraction);
      threshold_q <= threshold;
    end
  end

  // Select taps, tap 0 is the current beat
  logic [SAMPLE_W-1:0] history_q[1:TAPS-1];
  logic [SAMPLE_W-1:0] taps     [0:TAPS-1];

  always_comb begin
    taps[0] = in_sample;
    for (int index = 1; index < TAPS; index++) begin
      taps[index] = history_q[index];
    end
  end

  // Clear the history so that samples before the first beat read as 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 1; index < TAPS; index++) begin
        history_q[index] <= '0;
      end
    end else if (in_valid) begin
      history_q[1] <= in_sample;
      for (int index = 2; index < TAPS; index++) begin
        history_q[index] <= history_q[index-1];
      end
    end
  end

  // Form the rise and the fraction product
  logic signed [RISE_DIFF_W-1:0] rise_diff_1_q;
  logic        [   SAMPLE_W-1:0] delayed_1_q;
  logic        [   SAMPLE_W-1:0] base_1_q;
  logic        [  PRODUCT_W-1:0] product_1_q;

  always_ff @(posedge clk) begin
    rise_diff_1_q <= $signed({1'b0, in_sample}) - $signed({1'b0, taps[rise_now]});
    delayed_1_q <= taps[cfd_delay_now];
    base_1_q <= taps[rise_now];
    product_1_q <= cfd_fraction_now * in_sample;
  end

  // Test the threshold and form the CFD terms
  // The level leaves this stage as two partial products, so the multiply ends without its carry
  // chain. The next stage adds them, and tests the CFD against their sum in carry-save form.
  logic                     rise_ok_2_q;
  logic signed [ CFD_W-1:0] cfd_2_q;
  logic        [PART_W-1:0] level_high_2_q;
  logic        [PART_W-1:0] level_low_2_q;

  always_ff @(posedge clk) begin
    rise_ok_2_q <= rise_diff_1_q >= $signed({1'b0, threshold_q});
    cfd_2_q <= $signed({2'b00, delayed_1_q, CFD_FRACTION_W'(0)}) - $signed({2'b00, product_1_q});
    level_high_2_q <= PART_W'(weight_q) * PART_W'(base_1_q[SAMPLE_W-1:BASE_LOW_W]);
    level_low_2_q <= PART_W'(weight_q) * PART_W'(base_1_q[BASE_LOW_W-1:0]);
  end

  // Sum the level and subtract it from the CFD in one carry chain each
  logic [  LEVEL_W-1:0] level_2;
  logic [COMPARE_W-1:0] cfd_wide;
  logic [COMPARE_W-1:0] high_inverted;
  logic [COMPARE_W-1:0] low_inverted;
  logic [COMPARE_W-1:0] margin_sum;
  logic [COMPARE_W-2:0] margin_carry;
  logic [COMPARE_W-1:0] margin;

  always_comb begin
    level_2 = {level_high_2_q, BASE_LOW_W'(0)} + LEVEL_W'(level_low_2_q);
    cfd_wide = COMPARE_W'(cfd_2_q);
    high_inverted = ~COMPARE_W'({level_high_2_q, BASE_LOW_W'(0)});
    low_inverted = ~COMPARE_W'(level_low_2_q);
    margin_sum = cfd_wide ^ high_inverted ^ low_inverted;
    margin_carry = (cfd_wide[COMPARE_W-2:0] & high_inverted[COMPARE_W-2:0])
        | (cfd_wide[COMPARE_W-2:0] & low_inverted[COMPARE_W-2:0])
        | (high_inverted[COMPARE_W-2:0] & low_inverted[COMPARE_W-2:0]);
    margin = margin_sum + {margin_carry, 1'b1} + COMPARE_W'(1);
  end

  // Compare against the level of an arm starting here, one sample before,
  // or earlier with the latched level
  always_ff @(posedge clk) begin
    out_rise_ok <= rise_ok_2_q;
    out_cfd <= cfd_2_q;
    out_level <= level_2;
    out_above_own <= !margin[COMPARE_W-1];
    out_above_previous <= cfd_2_q >= $signed({1'b0, out_level});
    out_above_latched <= cfd_2_q >= $signed({1'b0, level_latched});
  end

endmodule
