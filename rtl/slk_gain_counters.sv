// Gain engine counter bank

module slk_gain_counters
  import slk_gain_pkg::*;
#(
    localparam int unsigned INCREMENT_W = TIMEOUTS_INCREMENT_W,
    localparam int unsigned INDEX_W = 4
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic [GAIN_COUNTER_COUNT-1:0][INCREMENT_W-1:0] increment,
    input  logic [           INDEX_W-1:0]                  read_index,
    output logic [                  31:0]                  read_low,
    output logic [                  31:0]                  read_high,
    output logic                                           read_carry
);

  localparam int unsigned HALF_W = GAIN_COUNTER_W / 2;

  // Refuse a bank that the index cannot reach
  if (GAIN_COUNTER_COUNT > (1 << INDEX_W) || INCREMENT_W >= HALF_W) begin : gen_bad_size
    $fatal(1, "slk_gain_counters: too many counters or too wide an increment");
  end

  // Each counter is two halves with a carry flop between them
  // A 64-bit add does not fit the clock, so the low half's carry reaches the high half a clock
  // later. The count of a clock is low + 2^32 (high + carry).
  logic [GAIN_COUNTER_COUNT-1:0][HALF_W-1:0] low_q;
  logic [GAIN_COUNTER_COUNT-1:0]             carry_q;
  logic [GAIN_COUNTER_COUNT-1:0][HALF_W-1:0] high_q;
  logic [GAIN_COUNTER_COUNT-1:0][HALF_W-1:0] low_sum;
  logic [GAIN_COUNTER_COUNT-1:0]             low_carry;

  // Add the increments
  always_comb begin
    for (int index = 0; index < GAIN_COUNTER_COUNT; index++) begin
      {low_carry[index], low_sum[index]} = {1'b0, low_q[index]} + (HALF_W + 1)'(increment[index]);
    end
  end

  // Count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_q   <= '0;
      carry_q <= '0;
      high_q  <= '0;
    end else begin
      for (int index = 0; index < GAIN_COUNTER_COUNT; index++) begin
        low_q[index]   <= low_sum[index];
        carry_q[index] <= low_carry[index];
        high_q[index]  <= high_q[index] + HALF_W'(carry_q[index]);
      end
    end
  end

  // Read one counter
  // The carry in flight is handed out beside the high half and added by the reader.
  always_comb begin
    read_low   = '0;
    read_high  = '0;
    read_carry = 1'b0;
    if (read_index < INDEX_W'(GAIN_COUNTER_COUNT)) begin
      read_low   = low_q[read_index];
      read_high  = high_q[read_index];
      read_carry = carry_q[read_index];
    end
  end

endmodule
