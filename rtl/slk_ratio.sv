// Tail-to-total ratio and energy bin

module slk_ratio
  import slk_pkg::*;
(
    input  logic                      clk,
    input  slk_sum_t                  total_sum,
    input  slk_sum_t                  tail_sum,
    input  logic     [BIN_BASE_W-1:0] bin_base,
    output logic     [     BIN_W-1:0] bin,
    output logic     [   RATIO_W-1:0] ratio,
    output logic                      ratio_invalid
);

  // The bin is ready two clocks after the sums and the ratio five clocks after
  // them. The datapath carries no valid bit, so the caller times its own stages.
  // A positive total has its leading one in bits 22:0.
  localparam int unsigned MAG_W = SUM_W - 1;
  localparam int unsigned SHIFT_W = $clog2(MAG_W);
  localparam int unsigned POS_W = $clog2(MAG_W);
  localparam int unsigned DIFF_W = POS_W + 1;
  localparam int unsigned PART_W = 8;
  localparam int unsigned HIGH_PART_W = MAG_W - 2 * PART_W;
  localparam int unsigned PART_PRODUCT_W = PART_W + RECIP_W;
  localparam int unsigned HIGH_PRODUCT_W = HIGH_PART_W + RECIP_W;
  localparam int unsigned CARRY_W = PART_PRODUCT_W - PART_W;
  localparam int unsigned UPPER_W = HIGH_PRODUCT_W + PART_W;
  localparam int unsigned QUOTIENT_W = RATIO_W + 1;
  localparam int unsigned QUOTIENT_LSB = MAG_W + 1 - PART_W;

  // The quotient must fill the top of the upper sum
  if (UPPER_W != QUOTIENT_LSB + QUOTIENT_W) begin : gen_bad_widths
    $fatal(1, "slk_ratio: partial product widths do not match the quotient");
  end
  localparam int unsigned BIN_OCTAVES = 1 << (BIN_W - 2);
  localparam logic [BIN_W-1:0] BIN_TOP = '1;

  // Stage 1: leading one, validity and tail against total
  logic [SHIFT_W-1:0] lead_zeros;
  logic [  POS_W-1:0] lead_position;
  logic               total_positive;
  logic               invalid_d;
  logic               tail_full_d;

  always_comb begin
    lead_zeros = SHIFT_W'(MAG_W - 1);
    lead_position = '0;
    for (int bit_index = 0; bit_index < MAG_W; bit_index++) begin
      if (total_sum[bit_index]) begin
        lead_zeros = SHIFT_W'(MAG_W - 1 - bit_index);
        lead_position = POS_W'(bit_index);
      end
    end
    total_positive = !total_sum[SUM_W-1] && (total_sum != '0);
    invalid_d = !total_positive || tail_sum[SUM_W-1];
    tail_full_d = tail_sum >= total_sum;
  end

  logic [SHIFT_W-1:0] lead_zeros_q1;
  logic [  POS_W-1:0] lead_position_q1;
  logic               total_positive_q1;
  logic               invalid_q1;
  logic               tail_full_q1;
  logic [  MAG_W-1:0] total_q1;
  logic [  MAG_W-1:0] tail_q1;

  always_ff @(posedge clk) begin
    lead_zeros_q1 <= lead_zeros;
    lead_position_q1 <= lead_position;
    total_positive_q1 <= total_positive;
    invalid_q1 <= invalid_d;
    tail_full_q1 <= tail_full_d;
    total_q1 <= total_sum[MAG_W-1:0];
    tail_q1 <= tail_sum[MAG_W-1:0];
  end

  // Stage 2: normalize both sums and form the bin
  // Only the index bits of the normalized total are used, the leading one and
  // the bits below the index are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ MAG_W-1:0] total_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ MAG_W-1:0] tail_norm;
  logic signed [DIFF_W-1:0] octave;
  logic        [ BIN_W-1:0] bin_d;

  always_comb begin
    total_norm = total_q1 << lead_zeros_q1;
    tail_norm = tail_q1 << lead_zeros_q1;
    octave = $signed({1'b0, lead_position_q1}) - $signed({1'b0, bin_base});
    if (!total_positive_q1 || octave < 0) begin
      bin_d = '0;
    end else if (octave >= DIFF_W'(BIN_OCTAVES)) begin
      bin_d = BIN_TOP;
    end else begin
      bin_d = {octave[BIN_W-3:0], total_norm[MAG_W-2-:2]};
    end
  end

  logic [RECIP_INDEX_W-1:0] recip_index_q2;
  logic [        MAG_W-1:0] tail_norm_q2;
  logic                     invalid_q2;
  logic                     tail_full_q2;

  always_ff @(posedge clk) begin
    recip_index_q2 <= total_norm[MAG_W-2-:RECIP_INDEX_W];
    tail_norm_q2 <= tail_norm;
    invalid_q2 <= invalid_q1;
    tail_full_q2 <= tail_full_q1;
    bin <= bin_d;
  end

  // Stage 3: reciprocal of the interval midpoint
  logic [RECIP_W-1:0] recip;

  slk_recip_rom u_recip_rom (
      .index(recip_index_q2),
      .value(recip)
  );

  logic [RECIP_W-1:0] recip_q3;
  logic [  MAG_W-1:0] tail_norm_q3;
  logic               invalid_q3;
  logic               tail_full_q3;

  always_ff @(posedge clk) begin
    recip_q3 <= recip;
    tail_norm_q3 <= tail_norm_q2;
    invalid_q3 <= invalid_q2;
    tail_full_q3 <= tail_full_q2;
  end

  // Stage 4: three partial products of at most 8 x 18 bits
  // The low bits of the low product cannot carry into the quotient, so they are
  // not kept.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PART_PRODUCT_W-1:0] low_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PART_PRODUCT_W-1:0] middle_product;
  logic [HIGH_PRODUCT_W-1:0] high_product;
  logic [       CARRY_W-1:0] low_carry_q4;
  logic [PART_PRODUCT_W-1:0] middle_product_q4;
  logic [HIGH_PRODUCT_W-1:0] high_product_q4;
  logic                      invalid_q4;
  logic                      tail_full_q4;

  always_comb begin
    low_product = PART_PRODUCT_W'(tail_norm_q3[PART_W-1:0]) * PART_PRODUCT_W'(recip_q3);
    middle_product = PART_PRODUCT_W'(tail_norm_q3[2*PART_W-1:PART_W]) * PART_PRODUCT_W'(recip_q3);
    high_product = HIGH_PRODUCT_W'(tail_norm_q3[MAG_W-1:2*PART_W]) * HIGH_PRODUCT_W'(recip_q3);
  end

  always_ff @(posedge clk) begin
    low_carry_q4 <= low_product[PART_PRODUCT_W-1:PART_W];
    middle_product_q4 <= middle_product;
    high_product_q4 <= high_product;
    invalid_q4 <= invalid_q3;
    tail_full_q4 <= tail_full_q3;
  end

  // Stage 5: add the partial products above the low part
  // The bits below the quotient only produce its carry in.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   UPPER_W-1:0] upper;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [QUOTIENT_W-1:0] quotient_q5;
  logic                  invalid_q5;
  logic                  tail_full_q5;

  always_comb begin
    upper = {high_product_q4, PART_W'(0)} + UPPER_W'(middle_product_q4) + UPPER_W'(low_carry_q4);
  end

  always_ff @(posedge clk) begin
    quotient_q5  <= upper[QUOTIENT_LSB+:QUOTIENT_W];
    invalid_q5   <= invalid_q4;
    tail_full_q5 <= tail_full_q4;
  end

  // Saturate and apply the special cases
  always_comb begin
    ratio_invalid = invalid_q5;
    if (invalid_q5) begin
      ratio = '0;
    end else if (tail_full_q5 || quotient_q5[RATIO_W]) begin
      ratio = '1;
    end else begin
      ratio = quotient_q5[RATIO_W-1:0];
    end
  end

endmodule
