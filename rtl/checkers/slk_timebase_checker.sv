// Time base checker

module slk_timebase_checker
  import slk_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      sync_arm,
    input logic      sync_rise,
    input logic      run,
    input logic      idle,
    input slk_time_t now,
    input logic      sync_armed,
    input logic      sync_loaded,
    input logic      sync_missed
);

  // Remember the previous clock
  logic      counting_q;
  slk_time_t now_q;
  logic      armed_edge_q;
  logic      allowed_q;
  logic      rearm_q;
  logic      armed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counting_q <= 1'b0;
      armed_edge_q <= 1'b0;
      allowed_q <= 1'b0;
      rearm_q <= 1'b0;
      armed_q <= 1'b0;
    end else begin
      counting_q <= 1'b1;
      armed_edge_q <= sync_armed && sync_rise;
      allowed_q <= !run && idle;
      rearm_q <= sync_arm;
      armed_q <= sync_armed;
    end
    now_q <= now;
  end

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled, and an attempt that
  // looks back needs the clocks it reads out of reset.

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !counting_q |-> now == '0)
  else $error("time base: now %0d in the first clock after reset", now);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && counting_q && !sync_loaded |-> now == now_q + 1'b1)
  else $error("time base: now went from %0d to %0d", now_q, now);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !(sync_loaded && sync_missed))
  else $error("time base: sync loaded and missed together");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && sync_loaded |-> armed_edge_q && allowed_q && now[TIME_W-1:TS_W+1] == '0)
  else $error("time base: load without an armed edge in an idle block");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && sync_missed |-> armed_edge_q && !allowed_q)
  else $error("time base: miss reported for an edge that could load");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (sync_loaded || sync_missed) |-> sync_armed == rearm_q)
  else $error("time base: arm not used up by the edge");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && armed_q && !sync_armed && !rearm_q |-> sync_loaded || sync_missed)
  else $error("time base: arm used up without a sync result");

endmodule

bind slk_timebase slk_timebase_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .sync_arm(sync_arm),
    .sync_rise(sync_rise),
    .run(run),
    .idle(idle),
    .now(now),
    .sync_armed(sync_armed),
    .sync_loaded(sync_loaded),
    .sync_missed(sync_missed)
);
