// CFD crossing interpolator

module slk_interpolator
  import slk_pkg::*;
#(
    localparam int unsigned LEVEL_W = SAMPLE_W + CFD_FRACTION_W + 1,
    localparam int unsigned TABLE_W = FRACTION_TABLE_DEPTH * FRAC_W
) (
    input logic clk,
    input logic rst_n,

    // Crossing from the decision
    input logic                      in_valid,
    input logic        [LEVEL_W-1:0] level,
    input logic signed [  CFD_W-1:0] cfd_before,
    input logic signed [  CFD_W-1:0] cfd_after,

    // Shared fraction-correction table, entry q in bits 6q+5:6q
    input logic [TABLE_W-1:0] fraction_table,

    output logic              out_valid,
    output logic [FRAC_W-1:0] out_fraction
);

  localparam int unsigned DIVIDE_W = LEVEL_W;
  localparam int unsigned WIDE_W = CFD_W + 1;
  localparam int unsigned STEPS = FRAC_W;

  // Form a = -y(m - 1) and a + b = y(m) - y(m - 1). Both lie in 1 to
  // 2^23 - 1, so the top two bits of each difference are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [WIDE_W-1:0] numerator_wide;
  logic signed [WIDE_W-1:0] divisor_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    numerator_wide = $signed({2'b00, level}) - WIDE_W'(cfd_before);
    divisor_wide   = WIDE_W'(cfd_after) - WIDE_W'(cfd_before);
  end

  logic                valid_q    [  0:STEPS];
  logic [DIVIDE_W-1:0] remainder_q[0:STEPS-1];
  logic [DIVIDE_W-1:0] divisor_q  [0:STEPS-1];
  logic [  FRAC_W-1:0] quotient_q [  0:STEPS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage <= STEPS; stage++) begin
        valid_q[stage] <= 1'b0;
      end
    end else begin
      valid_q[0] <= in_valid;
      for (int stage = 1; stage <= STEPS; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
      end
    end
  end

  // Restoring division, one quotient bit per stage. The remainder never
  // exceeds the divisor, so a = a + b (b = 0) runs to all ones, which is the
  // clamp to 63.
  logic [DIVIDE_W+1:0] difference[0:STEPS-1];

  always_comb begin
    for (int stage = 0; stage < STEPS; stage++) begin
      difference[stage] = {1'b0, remainder_q[stage], 1'b0} - {2'b00, divisor_q[stage]};
    end
  end

  always_ff @(posedge clk) begin
    remainder_q[0] <= numerator_wide[DIVIDE_W-1:0];
    divisor_q[0]   <= divisor_wide[DIVIDE_W-1:0];
    quotient_q[0]  <= '0;
    for (int stage = 1; stage < STEPS; stage++) begin
      remainder_q[stage] <= difference[stage-1][DIVIDE_W+1] ? {remainder_q[stage-1][DIVIDE_W-2:0], 1'b0}
          : difference[stage-1][DIVIDE_W-1:0];
      divisor_q[stage] <= divisor_q[stage-1];
    end
    for (int stage = 1; stage <= STEPS; stage++) begin
      quotient_q[stage] <= {quotient_q[stage-1][FRAC_W-2:0], !difference[stage-1][DIVIDE_W+1]};
    end
  end

  // Look up the corrected fraction
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_q[STEPS];
    end
  end

  always_ff @(posedge clk) begin
    out_fraction <= fraction_table[quotient_q[STEPS]*FRAC_W+:FRAC_W];
  end

endmodule
