// Channel event and time counters

module slk_counters #(
    parameter int unsigned EVENT_COUNTERS = 11,
    parameter int unsigned INDEX_W = 4
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic [EVENT_COUNTERS-1:0] event_increment,
    input  logic                      live_increment,
    input  logic                      dead_increment,
    input  logic                      snapshot,
    input  logic                      clear,
    input  logic                      read_select,
    input  logic [       INDEX_W-1:0] read_index,
    output logic [              31:0] read_data
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned TIME_COUNT_W = 48;
  localparam int unsigned HALF_W = TIME_COUNT_W / 2;
  localparam int unsigned TIME_COUNTERS = 2;
  localparam int unsigned LIVE = 0;
  localparam int unsigned DEAD = 1;

  // Refuse a map that the read index cannot reach
  if (EVENT_COUNTERS + 2 * TIME_COUNTERS > (1 << INDEX_W)) begin : gen_bad_index
    $fatal(1, "slk_counters: INDEX_W too small for the counters");
  end

  logic [EVENT_COUNTERS-1:0][COUNT_W-1:0] count_q;
  logic [EVENT_COUNTERS-1:0][COUNT_W-1:0] snapshot_q;

  // Time counters are split in two halves with a carry flop between them
  logic [TIME_COUNTERS-1:0] time_increment;
  logic [TIME_COUNTERS-1:0][HALF_W-1:0] low_q;
  logic [TIME_COUNTERS-1:0][HALF_W-1:0] low_sum;
  logic [TIME_COUNTERS-1:0] low_carry;
  logic [TIME_COUNTERS-1:0] carry_q;
  logic [TIME_COUNTERS-1:0][HALF_W-1:0] high_q;
  logic [TIME_COUNTERS-1:0][HALF_W-1:0] high_sum;
  logic [TIME_COUNTERS-1:0][TIME_COUNT_W-1:0] time_snapshot_q;

  // Count events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q    <= '0;
      snapshot_q <= '0;
    end else begin
      for (int index = 0; index < EVENT_COUNTERS; index++) begin
        if (snapshot) begin
          snapshot_q[index] <= count_q[index];
        end
        if (clear) begin
          count_q[index] <= COUNT_W'(event_increment[index]);
        end else begin
          count_q[index] <= count_q[index] + COUNT_W'(event_increment[index]);
        end
      end
    end
  end

  // Add to each half
  assign time_increment[LIVE] = live_increment;
  assign time_increment[DEAD] = dead_increment;

  always_comb begin
    for (int index = 0; index < TIME_COUNTERS; index++) begin
      {low_carry[index], low_sum[index]} = {1'b0, low_q[index]} + (HALF_W + 1)'(time_increment[index]);
      high_sum[index] = high_q[index] + HALF_W'(carry_q[index]);
    end
  end

  // Count time
  // The carry still in flight belongs to the count, so the snapshot takes the high half with
  // the carry already added and reads exactly what one wide counter would hold.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_q <= '0;
      carry_q <= '0;
      high_q <= '0;
      time_snapshot_q <= '0;
    end else begin
      for (int index = 0; index < TIME_COUNTERS; index++) begin
        if (snapshot) begin
          time_snapshot_q[index] <= {high_sum[index], low_q[index]};
        end
        if (clear) begin
          low_q[index]   <= HALF_W'(time_increment[index]);
          carry_q[index] <= 1'b0;
          high_q[index]  <= '0;
        end else begin
          low_q[index]   <= low_sum[index];
          carry_q[index] <= low_carry[index];
          high_q[index]  <= high_sum[index];
        end
      end
    end
  end

  // Read a snapshot
  always_comb begin
    read_data = '0;
    if (read_select) begin
      if (read_index < INDEX_W'(EVENT_COUNTERS)) begin
        read_data = snapshot_q[read_index];
      end else begin
        case (read_index - INDEX_W'(EVENT_COUNTERS))
          INDEX_W'(0): read_data = time_snapshot_q[LIVE][31:0];
          INDEX_W'(1): read_data = 32'(time_snapshot_q[LIVE][TIME_COUNT_W-1:32]);
          INDEX_W'(2): read_data = time_snapshot_q[DEAD][31:0];
          INDEX_W'(3): read_data = 32'(time_snapshot_q[DEAD][TIME_COUNT_W-1:32]);
          default: read_data = '0;
        endcase
      end
    end
  end

endmodule
