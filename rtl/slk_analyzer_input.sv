// Analyzer record input

module slk_analyzer_input
  import slk_pkg::BEAT_W;
  import slk_pkg::CHANNEL_W;
  import slk_pkg::FLAG_W;
  import slk_pkg::FLAG_AFTER_LOSS;
  import slk_pkg::FRAC_W;
  import slk_pkg::TS_W;
  import slk_pkg::TS_EXT_W;
  import slk_pkg::REC_TS_LSB;
  import slk_pkg::REC_FRAC_LSB;
  import slk_pkg::REC_CHANNEL_LSB;
  import slk_pkg::REC_CLASS_LSB;
  import slk_pkg::REC_FLAGS_LSB;
  import slk_pkg::REC_TS_EXT_LSB;
  import slk_analyzer_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           s_axis_tvalid,
    output logic                                           s_axis_tready,
    input  logic                              [BEAT_W-1:0] s_axis_tdata,
    input  logic                                           s_axis_tlast,
           slk_analyzer_control_if.input_unit              control,
           slk_analyzer_event_if.source                    event_out
);

  localparam int unsigned CLASS_W = 2;
  localparam int unsigned HALF_W = 35;
  localparam int unsigned THRESHOLD_W = EVENT_TIME_W + 1;
  localparam int unsigned LOOKBACK_W = 22;
  localparam int unsigned SPAN_W = LONG_DELAY_W + 2;
  localparam int unsigned ROSSI_SPAN_LOG2 = 9;
  localparam logic [HALF_W-1:0] BREAK_GAP = HALF_W'(1) << BREAK_GAP_LOG2;

  typedef enum logic [1:0] {
    FRAME_FIRST,
    FRAME_SECOND,
    FRAME_RESYNC
  } frame_state_e;

  // One 70-bit compare in two halves
  typedef struct packed {
    logic high_greater;
    logic high_equal;
    logic low_at_least;
  } split_compare_t;

  // Compare a time with a threshold of one bit more, first half
  function automatic split_compare_t compare_halves(input slk_event_time_t time_value,
                                                    input logic [THRESHOLD_W-1:0] threshold);
    split_compare_t result;
    logic [THRESHOLD_W-HALF_W-1:0] time_high;
    time_high = {1'b0, time_value[EVENT_TIME_W-1:HALF_W]};
    result.high_greater = time_high > threshold[THRESHOLD_W-1:HALF_W];
    result.high_equal = time_high == threshold[THRESHOLD_W-1:HALF_W];
    result.low_at_least = time_value[HALF_W-1:0] >= threshold[HALF_W-1:0];
    return result;
  endfunction

  // Finish the compare
  function automatic logic at_least(input split_compare_t result);
    return result.high_greater || (result.high_equal && result.low_at_least);
  endfunction

  // Framing
  frame_state_e                        frame_state_q;
  logic                                beat;
  logic                                record_done;
  logic                                frame_error;
  slk_event_time_t                     first_time_q;
  logic              [  CHANNEL_W-1:0] first_channel_q;
  logic              [    CLASS_W-1:0] first_class_q;
  logic              [     FLAG_W-1:0] first_flags_q;

  // Look-back of the configuration
  logic              [     SPAN_W-1:0] gate_span_q;
  logic              [ LOOKBACK_W-1:0] lookback_q;
  logic              [ LOOKBACK_W-1:0] gate_lookback;
  logic              [ LOOKBACK_W-1:0] rossi_lookback;

  // Stage 0: selection and the low halves of the thresholds
  logic                                in_channel;
  logic                                selected;
  logic                                loss;
  logic              [     HALF_W-1:0] anchor_low;
  logic                                anchor_carry;
  logic              [     HALF_W-1:0] gap_low;
  logic                                gap_carry;

  // Stage 1: first half of the compares
  logic                                s1_valid_q;
  logic                                s1_frame_error_q;
  logic                                s1_running_q;
  logic                                s1_selected_q;
  logic                                s1_loss_q;
  slk_event_time_t                     s1_time_q;
  logic              [     HALF_W-1:0] s1_anchor_low_q;
  logic                                s1_anchor_carry_q;
  logic              [     HALF_W-1:0] s1_gap_low_q;
  logic                                s1_gap_carry_q;

  // Stage 2: decision and history write
  logic                                s2_valid_q;
  logic                                s2_frame_error_q;
  logic                                s2_running_q;
  logic                                s2_selected_q;
  logic                                s2_loss_q;
  slk_event_time_t                     s2_time_q;
  logic              [THRESHOLD_W-1:0] s2_anchor_threshold_q;
  logic              [THRESHOLD_W-1:0] s2_gap_threshold_q;
  split_compare_t                      s2_order_q;
  split_compare_t                      s2_gap_q;
  split_compare_t                      s2_warm_q;

  // Decision state, cleared while disabled
  logic                                have_last_q;
  slk_event_time_t                     last_time_q;
  logic              [THRESHOLD_W-1:0] gap_threshold_q;
  logic                                anchor_pending_q;
  logic              [THRESHOLD_W-1:0] warm_threshold_q;
  logic                                warm_q;
  logic                                warm_seen_q;

  // Decision
  logic                                in_order;
  logic                                break_mark;
  logic                                loss_now;
  logic                                pending_now;
  logic                                candidate;
  logic                                order_error;
  logic                                store;
  logic                                drop;
  logic                                becomes_anchor;
  logic                                warm_if_stored;
  logic                                warm_next;
  logic                                counted;

  // Stage 3: counter strobes
  slk_input_strobe_t                   strobe_q;

  // Ignore the fields the analyzer does not use
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                unused_fields;
  assign unused_fields = ^s_axis_tdata;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s_axis_tready = rst_n;

  // Frame the beats
  always_comb begin
    beat = s_axis_tvalid && s_axis_tready;
    record_done = beat && s_axis_tlast && frame_state_q == FRAME_SECOND;
    frame_error = beat && ((frame_state_q == FRAME_FIRST && s_axis_tlast)
        || (frame_state_q == FRAME_SECOND && !s_axis_tlast));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_state_q <= FRAME_FIRST;
    end else if (beat) begin
      case (frame_state_q)
        FRAME_FIRST: frame_state_q <= s_axis_tlast ? FRAME_FIRST : FRAME_SECOND;
        FRAME_SECOND: frame_state_q <= s_axis_tlast ? FRAME_FIRST : FRAME_RESYNC;
        default: frame_state_q <= s_axis_tlast ? FRAME_FIRST : FRAME_RESYNC;
      endcase
    end
  end

  // Hold the fields of a first beat
  always_ff @(posedge clk) begin
    if (beat && !s_axis_tlast && frame_state_q == FRAME_FIRST) begin
      first_time_q <= {
        s_axis_tdata[REC_TS_EXT_LSB+:TS_EXT_W],
        s_axis_tdata[REC_TS_LSB+:TS_W],
        s_axis_tdata[REC_FRAC_LSB+:FRAC_W]
      };
      first_channel_q <= s_axis_tdata[REC_CHANNEL_LSB+:CHANNEL_W];
      first_class_q <= s_axis_tdata[REC_CLASS_LSB+:CLASS_W];
      first_flags_q <= s_axis_tdata[REC_FLAGS_LSB+:FLAG_W];
    end
  end

  // Form the look-back in two steps
  // The configuration changes only while disabled, and the APB write that enables the
  // unit ends at least three clocks after the last configuration write, so the look-back
  // is settled before the first enabled record.
  always_comb begin
    gate_lookback  = LOOKBACK_W'(gate_span_q) << UNITS_PER_SAMPLE_LOG2;
    rossi_lookback = LOOKBACK_W'(1) << (ROSSI_SPAN_LOG2 + 32'(control.config_active.rossi_shift));
  end

  always_ff @(posedge clk) begin
    gate_span_q <= SPAN_W'(control.config_active.long_delay) + SPAN_W'(control.config_active.predelay)
        + SPAN_W'(control.config_active.gate);
    lookback_q <= (gate_lookback > rossi_lookback) ? gate_lookback : rossi_lookback;
  end

  // Select the record in its own clock
  always_comb begin
    in_channel = control.config_active.channel_mask[first_channel_q];
    selected = in_channel && control.config_active.class_mask[first_class_q]
        && (first_flags_q & control.config_active.flag_reject_mask) == '0;
    loss = in_channel && first_flags_q[FLAG_AFTER_LOSS];
    {anchor_carry, anchor_low} = {1'b0, first_time_q[HALF_W-1:0]} + (HALF_W + 1)'(lookback_q);
    {gap_carry, gap_low} = {1'b0, first_time_q[HALF_W-1:0]} + {1'b0, BREAK_GAP};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_frame_error_q <= 1'b0;
    end else begin
      s1_valid_q <= record_done && control.enable;
      s1_frame_error_q <= frame_error && control.enable;
    end
  end

  always_ff @(posedge clk) begin
    s1_running_q <= control.running;
    s1_selected_q <= selected;
    s1_loss_q <= loss;
    s1_time_q <= first_time_q;
    s1_anchor_low_q <= anchor_low;
    s1_anchor_carry_q <= anchor_carry;
    s1_gap_low_q <= gap_low;
    s1_gap_carry_q <= gap_carry;
  end

  // Compare the halves and finish the thresholds
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_frame_error_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_frame_error_q <= s1_frame_error_q;
    end
  end

  always_ff @(posedge clk) begin
    s2_running_q <= s1_running_q;
    s2_selected_q <= s1_selected_q;
    s2_loss_q <= s1_loss_q;
    s2_time_q <= s1_time_q;
    s2_anchor_threshold_q <= {
      (THRESHOLD_W - HALF_W)'(s1_time_q[EVENT_TIME_W-1:HALF_W]) + (THRESHOLD_W - HALF_W)'(s1_anchor_carry_q),
      s1_anchor_low_q
    };
    s2_gap_threshold_q <= {
      (THRESHOLD_W - HALF_W)'(s1_time_q[EVENT_TIME_W-1:HALF_W]) + (THRESHOLD_W - HALF_W)'(s1_gap_carry_q),
      s1_gap_low_q
    };
    s2_order_q <= compare_halves(s1_time_q, {1'b0, last_time_q});
    s2_gap_q <= compare_halves(s1_time_q, gap_threshold_q);
    s2_warm_q <= compare_halves(s1_time_q, warm_threshold_q);
  end

  // Decide
  // The loss of this record moves the anchor before its own store, so a stored record
  // that carries the loss becomes the new anchor.
  always_comb begin
    in_order = !have_last_q || at_least(s2_order_q);
    break_mark = !have_last_q || at_least(s2_gap_q);
    loss_now = s2_valid_q && s2_loss_q;
    pending_now = anchor_pending_q || loss_now;
    candidate = s2_valid_q && s2_selected_q && in_order;
    order_error = s2_valid_q && s2_selected_q && !in_order;
    store = candidate && !event_out.full;
    drop = candidate && event_out.full;
    becomes_anchor = store && pending_now;
    warm_if_stored = !loss_now && (warm_q || (!anchor_pending_q && at_least(s2_warm_q)));
    warm_next = store ? warm_if_stored : !loss_now && !drop && warm_q;
    counted = s2_running_q && warm_if_stored;
  end

  // Write the history
  always_comb begin
    event_out.valid = store;
    event_out.entry.break_mark = break_mark;
    event_out.entry.counted = counted;
    event_out.entry.time_units = s2_time_q[STORED_TIME_W-1:0];
  end

  // Keep the last stored event and the anchor
  always_ff @(posedge clk) begin
    if (!rst_n || !control.enable) begin
      have_last_q <= 1'b0;
      anchor_pending_q <= 1'b1;
      warm_q <= 1'b0;
    end else begin
      have_last_q <= have_last_q || store;
      anchor_pending_q <= !becomes_anchor && (pending_now || drop);
      warm_q <= warm_next;
    end
  end

  always_ff @(posedge clk) begin
    if (store) begin
      last_time_q <= s2_time_q;
      gap_threshold_q <= s2_gap_threshold_q;
    end
    if (becomes_anchor) begin
      warm_threshold_q <= s2_anchor_threshold_q;
    end
  end

  // Show WARM from the fourth clock after the record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      warm_seen_q <= 1'b0;
    end else begin
      warm_seen_q <= warm_q && control.enable;
    end
  end

  assign control.warm = warm_seen_q && control.enable;

  // Strobe the counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strobe_q <= '0;
    end else begin
      strobe_q.record <= s2_valid_q;
      strobe_q.selected <= s2_valid_q && s2_selected_q;
      strobe_q.stored <= store;
      strobe_q.trigger <= store && counted;
      strobe_q.history_drop <= drop;
      strobe_q.order_error <= order_error;
      strobe_q.frame_error <= s2_frame_error_q;
      strobe_q.upstream_loss <= loss_now;
    end
  end

  assign control.input_strobe = strobe_q;
  assign control.lost = strobe_q.upstream_loss || strobe_q.history_drop;
  assign control.input_busy = (s1_valid_q && s1_running_q) || (s2_valid_q && s2_running_q);

endmodule
