// Filter input checker

module slk_filter_input_checker
  import slk_filter_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     s_axis_tvalid,
    input logic                                     s_axis_tready,
    input logic               [  FILTER_BEAT_W-1:0] s_axis_tdata,
    input logic                                     s_axis_tlast,
    input logic                                     enable,
    input logic               [                1:0] frame_state,
    input logic                                     tready,
    input logic                                     hold,
    input logic                                     release_held,
    input logic                                     record_valid,
    input logic               [FILTER_RECORD_W-1:0] record,
    input slk_filter_fields_t                       fields,
    input logic                                     record_enable,
    input logic                                     record_fresh,
    input logic                                     count_record_in,
    input logic                                     count_frame_error,
    input logic                                     holding
);

  // Field positions in the record
  localparam int unsigned TIMESTAMP_LSB = 0;
  localparam int unsigned TIMESTAMP_W = 48;
  localparam int unsigned FRACTION_LSB = 48;
  localparam int unsigned FRACTION_W = 6;
  localparam int unsigned CHANNEL_LSB = 56;
  localparam int unsigned CLASS_LSB = 85;
  localparam int unsigned FLAGS_LSB = 88;
  localparam int unsigned TIMESTAMP_EXT_LSB = 112;
  localparam int unsigned TIMESTAMP_EXT_W = 16;

  // Framing states as the unit encodes them
  localparam logic [1:0] STATE_FIRST = 2'd0;
  localparam logic [1:0] STATE_SECOND = 2'd1;
  localparam logic [1:0] STATE_RESYNC = 2'd2;

  // Reference framing
  logic                                     beat;
  logic                                     held_q;
  logic                                     resync_q;
  logic                                     take;
  logic                                     discard;
  logic                                     complete;
  logic                                     faulty;
  logic               [  FILTER_BEAT_W-1:0] first_beat_q;
  logic               [                1:0] state_expected;

  // Reference record and strobes one clock on
  logic                                     fresh_q;
  logic                                     complete_q;
  logic                                     faulty_q;
  logic               [FILTER_RECORD_W-1:0] record_q;
  logic                                     enable_q;
  logic                                     fresh_expected_q;
  slk_filter_fields_t                       fields_expected;

  // Clock 0
  logic                                     in_reset_q;
  logic                                     first;

  always_comb begin
    beat = s_axis_tvalid && s_axis_tready;
    take = beat && !held_q && !resync_q && !s_axis_tlast;
    discard = beat && held_q && !s_axis_tlast;
    complete = beat && held_q && s_axis_tlast;
    faulty = discard || (beat && !held_q && !resync_q && s_axis_tlast);
    if (held_q) begin
      state_expected = STATE_SECOND;
    end else if (resync_q) begin
      state_expected = STATE_RESYNC;
    end else begin
      state_expected = STATE_FIRST;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q   <= 1'b0;
      resync_q <= 1'b0;
    end else if (beat) begin
      held_q   <= take;
      resync_q <= discard || (resync_q && !s_axis_tlast);
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      first_beat_q <= s_axis_tdata;
    end
  end

  // Follow the first enabled record
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      fresh_q <= 1'b1;
    end else if (complete) begin
      fresh_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      complete_q <= 1'b0;
      faulty_q   <= 1'b0;
    end else begin
      complete_q <= complete;
      faulty_q   <= faulty;
    end
  end

  always_ff @(posedge clk) begin
    if (complete) begin
      record_q <= {s_axis_tdata, first_beat_q};
      enable_q <= enable;
      fresh_expected_q <= enable && fresh_q;
    end
  end

  // Take the fields by their record bits
  always_comb begin
    fields_expected.key = {
      record_q[TIMESTAMP_EXT_LSB+:TIMESTAMP_EXT_W],
      record_q[TIMESTAMP_LSB+:TIMESTAMP_W],
      record_q[FRACTION_LSB+:FRACTION_W]
    };
    fields_expected.channel = record_q[CHANNEL_LSB+:FILTER_CHANNEL_W];
    fields_expected.class_code = record_q[CLASS_LSB+:FILTER_CLASS_W];
    fields_expected.flags = record_q[FLAGS_LSB+:FILTER_FLAGS_W];
  end

  always_ff @(posedge clk) begin
    in_reset_q <= !rst_n;
  end

  assign first = rst_n && in_reset_q;

  // Ready in reset and in clock 0
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else $error("input: s_axis_tready high in reset");

  assert property (@(posedge clk) first |-> !s_axis_tready)
  else $error("input: s_axis_tready high in clock 0");

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled.

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> s_axis_tready == tready)
  else $error("input: s_axis_tready is not the credit's ready");

  // Framing
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> frame_state == state_expected)
  else $error("input: framing state differs from the reference");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> holding == held_q)
  else $error("input: holding differs from the reference");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> hold == take)
  else $error("input: hold does not match the first beats taken");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> release_held == discard)
  else $error("input: release_held does not match the held beats discarded");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !(hold && release_held))
  else $error("input: hold and release_held in one clock");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && holding && !beat |=> holding)
  else $error("input: held first beat lost without a beat");

  // Records one clock after their second beat
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> record_valid == complete_q)
  else $error("input: record valid differs from the reference");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && record_valid |=> !record_valid)
  else $error("input: records in consecutive clocks");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && record_valid |-> record == record_q)
  else $error("input: record is not its two beats");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && record_valid |-> fields == fields_expected)
  else $error("input: record fields do not match the record bits");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && record_valid |-> record_enable == enable_q)
  else $error("input: record enable is not ENABLE in the arrival clock");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && record_valid |-> record_fresh == fresh_expected_q)
  else $error("input: record fresh differs from the reference");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !record_valid |-> !record_enable && !record_fresh)
  else $error("input: enable or fresh without a record");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && record_fresh |-> record_enable)
  else $error("input: fresh record that is not enabled");

  // Counter strobes
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> count_record_in == complete_q)
  else $error("input: record_in strobe does not match the records");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> count_frame_error == faulty_q)
  else $error("input: frame_error strobe does not match the framing errors");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> !(count_record_in && count_frame_error))
  else $error("input: record_in and frame_error strobes in one clock");

  // Known control outputs
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !$isunknown(
      {s_axis_tready, hold, release_held, holding, record_valid, count_record_in, count_frame_error}
  ))
  else $error("input: a control output is unknown");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !$isunknown(
      {record_enable, record_fresh}
  ))
  else $error("input: record enable or fresh is unknown");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && record_valid |-> !$isunknown(
      fields
  ))
  else $error("input: record fields unknown");

  // Cases reached
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && record_valid ##2 record_valid);

  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && beat && s_axis_tlast && state_expected == STATE_FIRST);

  cover property (@(posedge clk) disable iff (!rst_n) rst_n && discard);

  cover property (@(posedge clk) disable iff (!rst_n) rst_n && beat && resync_q && !s_axis_tlast);

  cover property (@(posedge clk) disable iff (!rst_n) rst_n && held_q && !s_axis_tready);

  cover property (@(posedge clk) disable iff (!rst_n) rst_n && record_valid && record_fresh);

  cover property (@(posedge clk) disable iff (!rst_n) rst_n && record_valid && !record_enable);

endmodule

bind slk_filter_input slk_filter_input_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata(s_axis_tdata),
    .s_axis_tlast(s_axis_tlast),
    .enable(settings.enable),
    .frame_state(frame_state_q),
    .tready(credit.tready),
    .hold(credit.hold),
    .release_held(credit.release_held),
    .record_valid(records.valid),
    .record(records.record),
    .fields(records.fields),
    .record_enable(records.enable),
    .record_fresh(records.fresh),
    .count_record_in(count.record_in),
    .count_frame_error(count.frame_error),
    .holding(status.holding)
);
