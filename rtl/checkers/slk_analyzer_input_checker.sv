// Analyzer input checker

module slk_analyzer_input_checker
  import slk_analyzer_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   s_axis_tready,
    input logic                                   enable,
    input logic                                   running,
    input logic               [ LONG_DELAY_W-1:0] long_delay,
    input logic               [   PREDELAY_W-1:0] predelay,
    input logic               [ COINC_GATE_W-1:0] gate,
    input logic               [ROSSI_SHIFT_W-1:0] rossi_shift,
    input slk_input_strobe_t                      input_strobe,
    input logic                                   warm,
    input logic                                   lost,
    input logic                                   input_busy,
    input logic                                   event_valid,
    input slk_history_entry_t                     event_entry,
    input logic                                   event_full,
    input logic               [              1:0] frame_state,
    input logic                                   record_done,
    input logic                                   frame_error,
    input logic                                   decide_valid,
    input logic                                   decide_selected,
    input logic                                   decide_loss,
    input slk_event_time_t                        decide_time
);

  localparam int unsigned WIDE_W = EVENT_TIME_W + 2;

  typedef logic [WIDE_W-1:0] wide_time_t;

  // Expected strobes, L_COUNT clocks behind the record
  logic            [L_COUNT-1:0] record_delay_q;
  logic            [L_COUNT-1:0] frame_error_delay_q;
  logic            [        1:0] busy_delay_q;
  logic            [        1:0] running_delay_q;

  // Reference decision state in plain 70-bit arithmetic
  logic                          have_last_q;
  slk_event_time_t               last_time_q;
  logic                          anchor_pending_q;
  slk_event_time_t               anchor_time_q;
  logic                          warm_q;
  logic                          warm_seen_q;
  logic                          loss_now;
  logic                          stored_now;
  logic                          dropped_now;
  logic                          model_pending;
  logic                          model_warm_if_stored;
  logic                          model_warm_next;
  wide_time_t                    gap;
  wide_time_t                    warm_margin;
  wide_time_t                    gate_units;
  wide_time_t                    rossi_units;
  wide_time_t                    lookback;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_delay_q <= '0;
      frame_error_delay_q <= '0;
      busy_delay_q <= '0;
      running_delay_q <= '0;
    end else begin
      running_delay_q <= {running_delay_q[0], running};
      record_delay_q <= {record_delay_q[L_COUNT-2:0], record_done && enable};
      frame_error_delay_q <= {frame_error_delay_q[L_COUNT-2:0], frame_error && enable};
      busy_delay_q <= {busy_delay_q[0], record_done && enable && running};
    end
  end

  // Model the anchor and WARM
  always_comb begin
    gate_units = (WIDE_W'(long_delay) + WIDE_W'(predelay) + WIDE_W'(gate)) * 64;
    rossi_units = WIDE_W'(512) << rossi_shift;
    lookback = (gate_units > rossi_units) ? gate_units : rossi_units;
    loss_now = decide_valid && decide_loss;
    stored_now = event_valid;
    dropped_now = decide_valid && decide_selected && !event_valid && event_full
        && (!have_last_q || decide_time >= last_time_q);
    model_pending = anchor_pending_q || loss_now;
    gap = WIDE_W'(decide_time) - WIDE_W'(last_time_q);
    warm_margin = WIDE_W'(decide_time) - lookback - WIDE_W'(anchor_time_q);
    model_warm_if_stored = !model_pending && (warm_q || !warm_margin[WIDE_W-1]);
    model_warm_next = stored_now ? model_warm_if_stored : !loss_now && !dropped_now && warm_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      have_last_q <= 1'b0;
      anchor_pending_q <= 1'b1;
      warm_q <= 1'b0;
    end else begin
      if (stored_now) begin
        have_last_q <= 1'b1;
        last_time_q <= decide_time;
        if (model_pending) begin
          anchor_time_q <= decide_time;
        end
      end
      anchor_pending_q <= stored_now ? 1'b0 : model_pending || dropped_now;
      warm_q <= model_warm_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      warm_seen_q <= 1'b0;
    end else begin
      warm_seen_q <= warm_q && enable;
    end
  end

  // Ready follows the reset
  assert property (@(posedge clk) s_axis_tready == rst_n)
  else $error("input: s_axis_tready is not rst_n");

  // The disable condition reads rst_n and enable after the clock edge, which leaves the
  // last clock of a reset and the last disabled clock live. Every attempt therefore also
  // needs rst_n, and enable where it disables, as sampled, and an attempt that looks back
  // needs the clocks it reads out of reset.

  // Framing
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> frame_state != 2'd3)
  else $error("input: illegal framing state");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !(record_done && frame_error))
  else $error("input: one beat both completes a record and breaks the framing");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> input_strobe.record == record_delay_q[L_COUNT-1])
  else $error("input: record strobe does not match the enabled records L_COUNT clocks back");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> input_strobe.frame_error == frame_error_delay_q[L_COUNT-1])
  else
    $error(
        "input: frame error strobe does not match the enabled framing errors L_COUNT clocks back"
    );

  // Outcome of every selected record
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> $onehot0(
      {input_strobe.stored, input_strobe.history_drop, input_strobe.order_error}
  ))
  else $error("input: a record has more than one outcome");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> input_strobe.selected == (input_strobe.stored || input_strobe.history_drop || input_strobe.order_error))
  else $error("input: selected record without exactly one outcome");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && input_strobe.selected |-> input_strobe.record)
  else $error("input: selected strobe without a record");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && input_strobe.upstream_loss |-> input_strobe.record)
  else $error("input: upstream loss strobe without a record");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && input_strobe.trigger |-> input_strobe.stored)
  else $error("input: trigger strobe without a stored event");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> lost == (input_strobe.upstream_loss || input_strobe.history_drop))
  else $error("input: lost pulse does not match the loss and drop strobes");

  // History writes
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && event_valid |-> !event_full)
  else $error("input: history written while full");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && event_valid |-> decide_valid && decide_selected)
  else $error("input: history written without a selected record");

  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      rst_n && enable && event_valid && have_last_q |-> decide_time >= last_time_q)
  else $error("input: stored time %0d before the last stored %0d", decide_time, last_time_q);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && event_valid |-> event_entry.time_units == decide_time[STORED_TIME_W-1:0])
  else $error("input: stored time bits do not match the record");

  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      rst_n && enable && event_valid |-> event_entry.break_mark == (!have_last_q || gap[WIDE_W-1:BREAK_GAP_LOG2] != '0))
  else $error("input: break bit %0d after a gap of %0d units", event_entry.break_mark, gap);

  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      rst_n && enable && event_valid |-> event_entry.counted == (running_delay_q[1] && model_warm_if_stored))
  else $error("input: counted bit %0d disagrees with RUNNING and WARM", event_entry.counted);

  // WARM from the fourth clock after the record
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> warm == (warm_seen_q && enable))
  else $error("input: WARM is %0d where the reference has %0d", warm, warm_seen_q && enable);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> 32'(rossi_shift) <= ROSSI_SHIFT_MAX)
  else $error("input: ROSSI_SHIFT above its maximum");

  // Draining sees every running record
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (busy_delay_q[0] || busy_delay_q[1]) |-> input_busy)
  else $error("input: a running record is in the pipeline without input_busy");

endmodule

bind slk_analyzer_input slk_analyzer_input_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tready(s_axis_tready),
    .enable(control.enable),
    .running(control.running),
    .long_delay(control.config_active.long_delay),
    .predelay(control.config_active.predelay),
    .gate(control.config_active.gate),
    .rossi_shift(control.config_active.rossi_shift),
    .input_strobe(control.input_strobe),
    .warm(control.warm),
    .lost(control.lost),
    .input_busy(control.input_busy),
    .event_valid(event_out.valid),
    .event_entry(event_out.entry),
    .event_full(event_out.full),
    .frame_state(frame_state_q),
    .record_done(record_done),
    .frame_error(frame_error),
    .decide_valid(s2_valid_q),
    .decide_selected(s2_selected_q),
    .decide_loss(s2_loss_q),
    .decide_time(s2_time_q)
);
