// Counter checker

module slk_counters_checker #(
    parameter int unsigned EVENT_COUNTERS = 11,
    parameter int unsigned COUNT_W = 32,
    parameter int unsigned HALF_W = 24,
    parameter int unsigned TIME_COUNTERS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic snapshot,
    input logic clear,
    input logic [EVENT_COUNTERS-1:0] event_increment,
    input logic [EVENT_COUNTERS-1:0][COUNT_W-1:0] count,
    input logic [EVENT_COUNTERS-1:0][COUNT_W-1:0] count_snapshot,
    input logic [TIME_COUNTERS-1:0] time_increment,
    input logic [TIME_COUNTERS-1:0][HALF_W-1:0] low,
    input logic [TIME_COUNTERS-1:0] carry,
    input logic [TIME_COUNTERS-1:0][HALF_W-1:0] high,
    input logic [TIME_COUNTERS-1:0][2*HALF_W-1:0] time_snapshot
);

  localparam int unsigned TIME_COUNT_W = 2 * HALF_W;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [TIME_COUNT_W-1:0] time_count_t;

  logic past_valid_q;
  logic snapshot_q;
  logic clear_q;
  count_t [EVENT_COUNTERS-1:0] expected_q;
  count_t [EVENT_COUNTERS-1:0] before_q;
  time_count_t [TIME_COUNTERS-1:0] time_value;
  time_count_t [TIME_COUNTERS-1:0] time_expected_q;
  time_count_t [TIME_COUNTERS-1:0] time_before_q;

  // Rebuild each split time counter as one wide count
  for (genvar index = 0; index < TIME_COUNTERS; index++) begin : gen_value
    assign time_value[index] = {high[index], low[index]} + (time_count_t'(carry[index]) << HALF_W);
  end

  // Remember the last clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
      snapshot_q   <= 1'b0;
      clear_q      <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
      snapshot_q   <= snapshot;
      clear_q      <= clear;
    end
    for (int index = 0; index < EVENT_COUNTERS; index++) begin
      before_q[index]   <= count[index];
      expected_q[index] <= count[index] + count_t'(event_increment[index]);
    end
    for (int index = 0; index < TIME_COUNTERS; index++) begin
      time_before_q[index]   <= time_value[index];
      time_expected_q[index] <= time_value[index] + time_count_t'(time_increment[index]);
    end
  end

  // Mark the counters that break each rule
  logic [EVENT_COUNTERS-1:0] event_lost;
  logic [EVENT_COUNTERS-1:0] event_stale;
  logic [EVENT_COUNTERS-1:0] event_miscounted;
  logic [ TIME_COUNTERS-1:0] time_lost;
  logic [ TIME_COUNTERS-1:0] time_stale;
  logic [ TIME_COUNTERS-1:0] time_miscounted;

  always_comb begin
    for (int index = 0; index < EVENT_COUNTERS; index++) begin
      event_lost[index] = count_snapshot[index] + count[index] != expected_q[index];
      event_stale[index] = count_snapshot[index] != before_q[index];
      event_miscounted[index] = count[index] != expected_q[index];
    end
    for (int index = 0; index < TIME_COUNTERS; index++) begin
      time_lost[index] = time_snapshot[index] + time_value[index] != time_expected_q[index];
      time_stale[index] = time_snapshot[index] != time_before_q[index];
      time_miscounted[index] = time_value[index] != time_expected_q[index];
    end
  end

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled, and an attempt that
  // looks back needs the clocks it reads out of reset.

  // Check the event counters
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && past_valid_q && clear_q |-> event_lost == '0)
  else $error("counters: event counters %b lost a count in a clear", event_lost);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && past_valid_q && snapshot_q |-> event_stale == '0)
  else $error("counters: event counter snapshots %b are not the old count", event_stale);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && past_valid_q && !clear_q |-> event_miscounted == '0)
  else $error("counters: event counters %b miscounted", event_miscounted);

  // Check the time counters
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && past_valid_q && clear_q |-> time_lost == '0)
  else $error("counters: time counters %b lost a count in a clear", time_lost);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && past_valid_q && snapshot_q |-> time_stale == '0)
  else $error("counters: time counter snapshots %b are not the old count", time_stale);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && past_valid_q && !clear_q |-> time_miscounted == '0)
  else $error("counters: time counters %b miscounted", time_miscounted);

endmodule

bind slk_counters slk_counters_checker #(
    .EVENT_COUNTERS(EVENT_COUNTERS),
    .COUNT_W(COUNT_W),
    .HALF_W(HALF_W),
    .TIME_COUNTERS(TIME_COUNTERS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .snapshot(snapshot),
    .clear(clear),
    .event_increment(event_increment),
    .count(count_q),
    .count_snapshot(snapshot_q),
    .time_increment(time_increment),
    .low(low_q),
    .carry(carry_q),
    .high(high_q),
    .time_snapshot(time_snapshot_q)
);
