// Trigger and timing

module slk_trigger
  import slk_pkg::*;
#(
    localparam int unsigned TABLE_W = FRACTION_TABLE_DEPTH * FRAC_W
) (
    input logic clk,
    input logic rst_n,

    slk_sample_if.sink samples,

    // Active configuration
    input logic [      SAMPLE_W-1:0] threshold,
    input logic [        RISE_W-1:0] rise,
    input logic [   CFD_DELAY_W-1:0] cfd_delay,
    input logic [CFD_FRACTION_W-1:0] cfd_fraction,
    input logic [   MIN_WIDTH_W-1:0] min_width,
    input logic [     HOLDOFF_W-1:0] holdoff,
    input logic [         PRE_W-1:0] pre,
    input logic [        GATE_W-1:0] short_len,
    input logic [        GATE_W-1:0] long_len,

    // Shared fraction-correction table, entry q in bits 6q+5:6q
    input logic [TABLE_W-1:0] fraction_table,

    // Event queue of the integrator holds 8 events
    input logic queue_full,

    slk_activity_if.source activity,
    slk_trigger_if.source  triggers,

    // Counter strobes
    output logic trigger_strobe,
    output logic rejected_strobe,
    output logic enabled_strobe,
    output logic dead_strobe
);

  localparam int unsigned LEVEL_W = SAMPLE_W + CFD_FRACTION_W + 1;
  localparam int unsigned FRONT_STAGES = 3;
  localparam int unsigned AGE_W = $clog2(CROSSING_SEARCH + 1);
  localparam int unsigned REACH_W = GATE_W + 2;
  localparam int unsigned CAPTURE_DELAY = L_BASE - 1 - FRONT_STAGES;

  // Carry the enable clock's marker to one stage ahead of the step
  logic restart_q[1:FRONT_STAGES-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 1; stage < FRONT_STAGES; stage++) begin
        restart_q[stage] <= 1'b0;
      end
    end else begin
      restart_q[1] <= samples.valid && samples.restart;
      for (int stage = 2; stage < FRONT_STAGES; stage++) begin
        restart_q[stage] <= restart_q[stage-1];
      end
    end
  end

  // Delay the beat side band
  logic      valid_q      [1:FRONT_STAGES];
  logic      applied_q    [1:FRONT_STAGES];
  logic      warmup_q     [1:FRONT_STAGES];
  logic      enabled_q    [1:FRONT_STAGES];
  logic      arm_allowed_q[1:FRONT_STAGES];
  logic      fault_q      [1:FRONT_STAGES];
  slk_tick_t tick_q       [1:FRONT_STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= FRONT_STAGES; stage++) begin
        valid_q[stage] <= 1'b0;
        applied_q[stage] <= 1'b0;
        arm_allowed_q[stage] <= 1'b0;
        enabled_q[stage] <= 1'b0;
      end
    end else begin
      valid_q[1] <= samples.valid;
      applied_q[1] <= samples.valid && samples.applied;
      arm_allowed_q[1] <= samples.valid && samples.arm_allowed;
      enabled_q[1] <= samples.valid && samples.enabled;
      for (int stage = 2; stage <= FRONT_STAGES; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
        applied_q[stage] <= applied_q[stage-1];
        arm_allowed_q[stage] <= arm_allowed_q[stage-1];
        enabled_q[stage] <= enabled_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    warmup_q[1] <= samples.warmup;
    fault_q[1]  <= samples.fault;
    tick_q[1]   <= samples.tick;
    for (int stage = 2; stage <= FRONT_STAGES; stage++) begin
      warmup_q[stage] <= warmup_q[stage-1];
      fault_q[stage]  <= fault_q[stage-1];
      tick_q[stage]   <= tick_q[stage-1];
    end
  end

  // Test the rise and the CFD signs
  logic        [LEVEL_W-1:0] level_latched_q;
  logic                      rise_ok;
  logic signed [  CFD_W-1:0] cfd;
  logic        [LEVEL_W-1:0] level;
  logic                      above_own;
  logic                      above_previous;
  logic                      above_latched;

  slk_cfd u_cfd (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_valid          (samples.valid),
      .in_applied        (samples.applied),
      .in_sample         (samples.sample),
      .threshold         (threshold),
      .rise              (rise),
      .cfd_delay         (cfd_delay),
      .cfd_fraction      (cfd_fraction),
      .level_latched     (level_latched_q),
      .out_rise_ok       (rise_ok),
      .out_cfd           (cfd),
      .out_level         (level),
      .out_above_own     (above_own),
      .out_above_previous(above_previous),
      .out_above_latched (above_latched)
  );

  // Load the arming-step configuration
  logic [MIN_WIDTH_W-1:0] min_width_q;
  logic [  HOLDOFF_W-1:0] holdoff_q;
  logic [     GATE_W-1:0] gate_span_q;
  logic [     GATE_W-1:0] gate_reach_q;
  logic [    REACH_W-1:0] gate_reach_wide;

  // The ports hold still for many clocks around the applied beat, so the
  // gate span can be registered from them one clock ahead of its use.
  always_ff @(posedge clk) begin
    gate_span_q <= (short_len > long_len) ? short_len : long_len;
  end

  always_comb begin
    gate_reach_wide = REACH_W'(gate_span_q) - REACH_W'(pre) - REACH_W'(2);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      min_width_q <= '0;
      holdoff_q <= '0;
      gate_reach_q <= '0;
    end else if (applied_q[FRONT_STAGES-1]) begin
      min_width_q <= min_width;
      holdoff_q <= holdoff;
      gate_reach_q <= gate_reach_wide[REACH_W-1] ? '0 : gate_reach_wide[GATE_W-1:0];
    end
  end

  // Track the arm
  logic                        arm_q;
  logic                        stale_arm_q;
  logic                        arm_next;
  logic        [    AGE_W-1:0] age_q;
  logic                        found_q;
  logic                        below_q;
  slk_tick_t                   onset_q;
  logic        [HOLDOFF_W-1:0] holdoff_left_q;
  logic        [   GATE_W-1:0] gate_arm_q;
  logic        [   GATE_W-1:0] gate_left_q;

  // Keep the previous beat and the crossing
  slk_tick_t                   previous_tick_q;
  logic signed [    CFD_W-1:0] previous_cfd_q;
  slk_tick_t                   cross_tick_q;
  logic signed [    CFD_W-1:0] cross_before_q;
  logic signed [    CFD_W-1:0] cross_after_q;

  // Decide at the arming step
  logic                        step_valid;
  logic                        in_holdoff;
  logic                        in_gate;
  logic                        armable;
  logic                        arm_start;
  logic                        above;
  logic                        width_open;
  logic                        width_fail;
  logic                        crossing;
  logic                        found;
  logic                        decide_trigger;
  logic                        decide_reject;

  always_comb begin
    step_valid = valid_q[FRONT_STAGES];
    in_holdoff = holdoff_left_q != '0;
    in_gate = gate_left_q != '0;
    armable = step_valid && arm_allowed_q[FRONT_STAGES] && !warmup_q[FRONT_STAGES] && !arm_q
        && !in_holdoff;
    arm_start = armable && rise_ok;

    // The latched level is not ready for the first sample after the onset
    above = (age_q == AGE_W'(1)) ? above_previous : above_latched;
    width_open = {1'b0, age_q} < (AGE_W + 1)'(min_width_q);
    width_fail = arm_q && width_open && !rise_ok;
    crossing = arm_q && !found_q && below_q && above;
    found = found_q || crossing;
    decide_trigger = arm_q && !width_fail && found && ({1'b0, age_q} + (AGE_W + 1)'(1))
        >= (AGE_W + 1)'(min_width_q);
    decide_reject = arm_q && (width_fail || (!found && age_q == AGE_W'(CROSSING_SEARCH)));
    arm_next = step_valid ? arm_start || (arm_q && !(decide_trigger || decide_reject)) : arm_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arm_q <= 1'b0;
      stale_arm_q <= 1'b0;
      age_q <= '0;
      found_q <= 1'b0;
      below_q <= 1'b0;
      holdoff_left_q <= '0;
      gate_arm_q <= '0;
      gate_left_q <= '0;
    end else begin
      if (step_valid) begin
        if (arm_start) begin
          arm_q   <= 1'b1;
          age_q   <= AGE_W'(1);
          found_q <= 1'b0;
          below_q <= !above_own;
        end else if (arm_q) begin
          arm_q   <= !(decide_trigger || decide_reject);
          age_q   <= age_q + AGE_W'(1);
          found_q <= found;
          below_q <= !above;
        end

        if (decide_trigger && !stale_arm_q) begin
          holdoff_left_q <= holdoff_q;
        end else if (in_holdoff) begin
          holdoff_left_q <= holdoff_left_q - HOLDOFF_W'(1);
        end

        if (crossing) begin
          gate_arm_q <= gate_reach_q;
        end else if (gate_arm_q != '0) begin
          gate_arm_q <= gate_arm_q - GATE_W'(1);
        end

        // A later trigger always ends its gates later, so it overwrites the count
        if (decide_trigger && !stale_arm_q) begin
          gate_left_q <= crossing ? gate_reach_q : (gate_arm_q != '0 ? gate_arm_q - GATE_W'(1) : '0);
        end else if (in_gate) begin
          gate_left_q <= gate_left_q - GATE_W'(1);
        end

        if (decide_trigger || decide_reject) begin
          stale_arm_q <= 1'b0;
        end
      end

      // Drop the hold-off and gates of earlier arms one clock ahead, so that the step of the
      // enable clock's sample already sees them gone. An arm still in progress is finished but
      // makes nothing busy from then on.
      if (restart_q[FRONT_STAGES-1]) begin
        holdoff_left_q <= '0;
        gate_left_q <= '0;
        stale_arm_q <= arm_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step_valid) begin
      previous_tick_q <= tick_q[FRONT_STAGES];
      previous_cfd_q  <= cfd;
    end
    if (arm_start) begin
      onset_q <= tick_q[FRONT_STAGES];
      level_latched_q <= level;
    end
    if (crossing) begin
      cross_tick_q   <= previous_tick_q;
      cross_before_q <= previous_cfd_q;
      cross_after_q  <= cfd;
    end
  end

  // Report activity and counter strobes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      activity.valid <= 1'b0;
      activity.busy <= 1'b0;
      activity.armed <= 1'b0;
      activity.holdoff <= 1'b0;
      trigger_strobe <= 1'b0;
      rejected_strobe <= 1'b0;
      enabled_strobe <= 1'b0;
      dead_strobe <= 1'b0;
    end else begin
      activity.valid <= step_valid;
      activity.busy <= step_valid && (arm_start || (arm_q && !stale_arm_q) || in_holdoff || in_gate);
      activity.armed <= step_valid && (arm_start || (arm_q && !stale_arm_q));
      activity.holdoff <= step_valid && in_holdoff;
      trigger_strobe <= step_valid && decide_trigger;
      rejected_strobe <= step_valid && decide_reject;
      enabled_strobe <= enabled_q[FRONT_STAGES];
      dead_strobe <= enabled_q[FRONT_STAGES] && (warmup_q[FRONT_STAGES] || arm_q || in_holdoff
          || !arm_allowed_q[FRONT_STAGES] || queue_full);
    end
  end

  always_ff @(posedge clk) begin
    activity.tick <= tick_q[FRONT_STAGES];
  end

  // Hold the decision until the trigger leaves
  logic                      decision_q;
  slk_tick_t                 held_onset_q;
  slk_tick_t                 held_tick_q;
  logic                      held_fault_q;
  logic        [LEVEL_W-1:0] held_level_q;
  logic signed [  CFD_W-1:0] held_before_q;
  logic signed [  CFD_W-1:0] held_after_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decision_q <= 1'b0;
    end else begin
      decision_q <= step_valid && decide_trigger;
    end
  end

  always_ff @(posedge clk) begin
    if (step_valid && decide_trigger) begin
      held_onset_q  <= onset_q;
      held_tick_q   <= found_q ? cross_tick_q : previous_tick_q;
      held_fault_q  <= fault_q[FRONT_STAGES];
      held_level_q  <= level_latched_q;
      held_before_q <= found_q ? cross_before_q : previous_cfd_q;
      held_after_q  <= found_q ? cross_after_q : cfd;
    end
  end

  // Take the baseline from the beat of tick onset + 7, the first one that
  // carries the evaluation of every sample before the onset
  logic [CAPTURE_DELAY-1:0] capture_q;
  logic [       BASE_W-1:0] held_baseline_q;
  logic                     held_settled_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_q <= '0;
    end else begin
      capture_q <= {capture_q[CAPTURE_DELAY-2:0], step_valid && arm_start};
    end
  end

  always_ff @(posedge clk) begin
    if (capture_q[CAPTURE_DELAY-1]) begin
      held_baseline_q <= samples.baseline;
      held_settled_q  <= samples.settled;
    end
  end

  // Interpolate the crossing
  logic              fraction_valid;
  logic [FRAC_W-1:0] fraction;

  slk_interpolator u_interpolator (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (decision_q),
      .level         (held_level_q),
      .cfd_before    (held_before_q),
      .cfd_after     (held_after_q),
      .fraction_table(fraction_table),
      .out_valid     (fraction_valid),
      .out_fraction  (fraction)
  );

  always_comb begin
    triggers.valid = fraction_valid;
    triggers.onset = held_onset_q;
    triggers.sample_tick = held_tick_q;
    triggers.fraction = fraction;
    triggers.baseline = held_baseline_q;
    triggers.settled = held_settled_q;
    triggers.fault = held_fault_q;
  end

  // Flag anything that can still arm or send a trigger
  logic trigger_in_flight;
  logic allowed_in_front;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trigger_in_flight <= 1'b0;
    end else if (step_valid && decide_trigger) begin
      trigger_in_flight <= 1'b1;
    end else if (fraction_valid) begin
      trigger_in_flight <= 1'b0;
    end
  end

  always_comb begin
    allowed_in_front = samples.valid && samples.arm_allowed;
    for (int stage = 1; stage <= FRONT_STAGES; stage++) begin
      allowed_in_front = allowed_in_front || arm_allowed_q[stage];
    end
    activity.active = arm_q || trigger_in_flight || allowed_in_front;
  end

endmodule
