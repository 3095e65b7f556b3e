// Trigger checker

module slk_trigger_checker
  import slk_pkg::*;
#(
    parameter int unsigned LEVEL_W = SAMPLE_W + CFD_FRACTION_W + 1,
    parameter int unsigned CAPTURE_DELAY = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        sample_valid,
    input slk_tick_t                   sample_tick,
    input logic                        activity_valid,
    input slk_tick_t                   activity_tick,
    input logic                        activity_busy,
    input logic                        activity_armed,
    input logic                        activity_holdoff,
    input logic                        activity_active,
    input logic                        trigger_valid,
    input logic                        step_valid,
    input slk_tick_t                   step_tick,
    input logic                        arm_start,
    input logic                        arm_active,
    input logic                        in_holdoff,
    input logic                        decide_trigger,
    input logic                        decide_reject,
    input slk_tick_t                   onset,
    input logic        [HOLDOFF_W-1:0] holdoff,
    input logic                        capture,
    input logic                        crossing_valid,
    input logic        [  LEVEL_W-1:0] crossing_level,
    input logic signed [    CFD_W-1:0] crossing_before,
    input logic signed [    CFD_W-1:0] crossing_after
);

  localparam int unsigned MIN_SPACING = HOLDOFF_MIN + 1;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned COUNT_MAX = (1 << COUNT_W) - 1;

  logic decision;
  logic trigger_decision;

  always_comb begin
    decision = step_valid && (decide_trigger || decide_reject);
    trigger_decision = step_valid && decide_trigger;
  end

  // Delay input beats to the activity beat
  logic      beat_valid_q[1:L_BUSY];
  slk_tick_t beat_tick_q [1:L_BUSY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= L_BUSY; stage++) begin
        beat_valid_q[stage] <= 1'b0;
        beat_tick_q[stage]  <= '0;
      end
    end else begin
      beat_valid_q[1] <= sample_valid;
      beat_tick_q[1]  <= sample_tick;
      for (int stage = 2; stage <= L_BUSY; stage++) begin
        beat_valid_q[stage] <= beat_valid_q[stage-1];
        beat_tick_q[stage]  <= beat_tick_q[stage-1];
      end
    end
  end

  // Delay arm starts to the baseline capture
  logic      start_q     [1:CAPTURE_DELAY];
  slk_tick_t start_tick_q[1:CAPTURE_DELAY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= CAPTURE_DELAY; stage++) begin
        start_q[stage] <= 1'b0;
        start_tick_q[stage] <= '0;
      end
    end else begin
      start_q[1] <= step_valid && arm_start;
      start_tick_q[1] <= step_tick;
      for (int stage = 2; stage <= CAPTURE_DELAY; stage++) begin
        start_q[stage] <= start_q[stage-1];
        start_tick_q[stage] <= start_tick_q[stage-1];
      end
    end
  end

  // Time trigger spacing and delivery
  logic               decided_any_q;
  logic [COUNT_W-1:0] since_decision_q;
  logic               pending_q;
  logic [COUNT_W-1:0] latency_q;
  logic [COUNT_W-1:0] decision_age;

  always_comb begin
    decision_age = COUNT_W'(sample_tick - step_tick);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decided_any_q <= 1'b0;
      since_decision_q <= '0;
      pending_q <= 1'b0;
      latency_q <= '0;
    end else begin
      if (trigger_decision) begin
        decided_any_q <= 1'b1;
        since_decision_q <= COUNT_W'(1);
      end else if (since_decision_q != COUNT_W'(COUNT_MAX)) begin
        since_decision_q <= since_decision_q + COUNT_W'(1);
      end

      if (trigger_decision) begin
        pending_q <= 1'b1;
        latency_q <= decision_age + COUNT_W'(1);
      end else if (trigger_valid) begin
        pending_q <= 1'b0;
      end else if (pending_q && latency_q != COUNT_W'(COUNT_MAX)) begin
        latency_q <= latency_q + COUNT_W'(1);
      end
    end
  end

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled, and an attempt that
  // looks back needs the clocks it reads out of reset.

  // Check activity alignment
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> activity_valid == beat_valid_q[L_BUSY])
  else $error("trigger: activity valid %0d, beat valid %0d", activity_valid, beat_valid_q[L_BUSY]);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && activity_valid |-> activity_tick == beat_tick_q[L_BUSY])
  else $error("trigger: activity tick %0d, expected %0d", activity_tick, beat_tick_q[L_BUSY]);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && activity_valid && (activity_armed || activity_holdoff) |-> activity_busy)
  else $error("trigger: armed or hold-off sample %0d not busy", activity_tick);

  // Check arms
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && decision |-> arm_active && step_tick != onset
      && (step_tick - onset) <= TICK_W'(CROSSING_SEARCH))
  else $error("trigger: decision at %0d for onset %0d", step_tick, onset);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !(decide_trigger && decide_reject))
  else $error("trigger: arm both triggered and rejected");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && step_valid && arm_start |-> !in_holdoff
      && !arm_active)
  else $error("trigger: arm started at %0d inside an arm or a hold-off", step_tick);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && arm_active |-> activity_active)
  else $error("trigger: arm in progress while not active");

  // Check hold-off and spacing
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && trigger_decision |-> holdoff >= HOLDOFF_W'(HOLDOFF_MIN))
  else $error("trigger: hold-off %0d below %0d", holdoff, HOLDOFF_MIN);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && trigger_decision && decided_any_q |-> since_decision_q >= COUNT_W'(MIN_SPACING))
  else $error("trigger: decisions %0d clocks apart", since_decision_q);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && trigger_decision |-> !pending_q)
  else $error("trigger: decision at %0d with a trigger still in flight", step_tick);

  // Check delivery within L_DEC
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && trigger_decision |-> sample_valid)
  else $error("trigger: no input beat to time the decision against");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && trigger_valid |-> pending_q)
  else $error("trigger: trigger sent without a decision");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && pending_q |-> latency_q < COUNT_W'(L_DEC) || (latency_q == COUNT_W'(L_DEC) && trigger_valid))
  else $error("trigger: trigger not sent within %0d clocks of its decision sample", L_DEC);

  // Check that the crossing brackets the level
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && crossing_valid |-> crossing_before < $signed(
      {1'b0, crossing_level}
  ) && crossing_after >= $signed(
      {1'b0, crossing_level}
  ))
  else
    $error(
        "trigger: crossing %0d, %0d does not bracket level %0d",
        crossing_before,
        crossing_after,
        crossing_level
    );

  // Check the baseline capture beat
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> capture == start_q[CAPTURE_DELAY])
  else $error("trigger: baseline capture out of step with the arm start");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && capture |-> sample_valid && sample_tick == start_tick_q[CAPTURE_DELAY] + TICK_W'(L_BASE - 1))
  else
    $error(
        "trigger: baseline taken at tick %0d for onset %0d",
        sample_tick,
        start_tick_q[CAPTURE_DELAY]
    );

endmodule

bind slk_trigger slk_trigger_checker #(
    .LEVEL_W(LEVEL_W),
    .CAPTURE_DELAY(CAPTURE_DELAY)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .sample_valid    (samples.valid),
    .sample_tick     (samples.tick),
    .activity_valid  (activity.valid),
    .activity_tick   (activity.tick),
    .activity_busy   (activity.busy),
    .activity_armed  (activity.armed),
    .activity_holdoff(activity.holdoff),
    .activity_active (activity.active),
    .trigger_valid   (triggers.valid),
    .step_valid      (step_valid),
    .step_tick       (tick_q[FRONT_STAGES]),
    .arm_start       (arm_start),
    .arm_active      (arm_q),
    .in_holdoff      (in_holdoff),
    .decide_trigger  (decide_trigger),
    .decide_reject   (decide_reject),
    .onset           (onset_q),
    .holdoff         (holdoff_q),
    .capture         (capture_q[CAPTURE_DELAY-1]),
    .crossing_valid  (decision_q),
    .crossing_level  (held_level_q),
    .crossing_before (held_before_q),
    .crossing_after  (held_after_q)
);
