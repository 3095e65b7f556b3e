// Baseline tracker checker

module slk_baseline_checker
  import slk_pkg::*;
#(
    parameter int unsigned RUN_W = 5
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   one_evaluate,
    input logic                   two_evaluate,
    input logic                   two_seed,
    input logic                   two_noise_clear,
    input logic                   two_busy,
    input logic                   two_inside,
    input logic [     BASE_W-1:0] baseline,
    input logic [     BASE_W-1:0] accumulator,
    input logic [   SETTLE_W-1:0] settle,
    input logic [EXCURSION_W-1:0] excursion,
    input logic [      RUN_W-1:0] run,
    input logic                   settled
);

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled, and an attempt that
  // looks back needs the clocks it reads out of reset.

  // Two clocks per update, so evaluated samples never overlap
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !(one_evaluate && two_evaluate))
  else $error("baseline: evaluated samples one clock apart");

  // State moves only on evaluated samples, and only as the sample allows
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) && baseline != $past(
      baseline
  ) |-> $past(
      two_evaluate && (two_seed || (!two_busy && two_inside))
  ))
  else $error("baseline: baseline changed without an evaluated quiet sample");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) && accumulator != $past(
      accumulator
  ) |-> $past(
      two_evaluate && !two_seed && !two_busy && two_inside
  ) || (accumulator == '0 && $past(
      two_evaluate && two_seed && two_noise_clear
  )))
  else $error("baseline: noise changed without an evaluated quiet sample or an enable seed");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && two_evaluate && two_noise_clear |-> two_seed)
  else $error("baseline: noise clear outside a seed");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) && (excursion != $past(
      excursion
  ) || run != $past(
      run
  ) || settle != $past(
      settle
  )) |-> $past(
      two_evaluate && (two_seed || !two_busy)
  ))
  else $error("baseline: timers moved on a busy or odd sample");

  // Counter bounds
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> run <= RUN_W'(IN_WINDOW_RUN))
  else $error("baseline: in-window run %0d past its limit", run);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) && $past(
      two_evaluate && two_seed
  ) |-> baseline[BASE_FRAC_W-1:0] == '0 && settle == '0 && excursion == '0 && run == '0 && !settled)
  else $error("baseline: seed left state behind");

endmodule

bind slk_baseline slk_baseline_checker #(
    .RUN_W(RUN_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .one_evaluate(one_evaluate_q),
    .two_evaluate(two_evaluate_q),
    .two_seed(two_seed_q),
    .two_noise_clear(two_noise_clear_q),
    .two_busy(two_busy_q),
    .two_inside(two_inside_q),
    .baseline(baseline_q),
    .accumulator(accumulator_q),
    .settle(settle_q),
    .excursion(excursion_q),
    .run(run_q),
    .settled(settled_q)
);
