// Gain input checker

module slk_gain_input_checker
  import slk_gain_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          s_axis_tready,
    input logic                                          enable,
    input logic              [GAIN_CHANNELS-1:0]         tracking,
    input logic              [              3:0]         class_mask,
    input logic              [ GAIN_FLAGS_W-1:0]         flag_reject_mask,
    input slk_gain_channel_t [GAIN_CHANNELS-1:0]         channel_settings,
    input logic              [              1:0]         frame_state,
    input logic                                          record_done,
    input logic                                          frame_error,
    input logic              [GAIN_CHANNEL_W-1:0]        record_channel,
    input logic              [ GAIN_CLASS_W-1:0]         record_class,
    input logic              [ GAIN_FLAGS_W-1:0]         record_flags,
    input logic signed       [     ENERGY_W-1:0]         record_energy,
    input logic                                          hit_valid,
    input logic              [GAIN_CHANNEL_W-1:0]        hit_channel,
    input slk_gain_side_e                                hit_side,
    input logic                                          count_record,
    input logic                                          count_selected,
    input logic                                          count_frame_error
);

  localparam int unsigned WIDE_W = 64;
  localparam int unsigned STROBE_DELAY = L_COUNT - 1;

  typedef logic signed [WIDE_W-1:0] wide_t;

  // Reference selection and window in plain wide arithmetic
  logic                                   selected;
  wide_t                                  energy;
  wide_t                                  peak;
  wide_t                                  half_width;
  slk_gain_side_e                         side;

  // Expected hits and strobes
  logic           [         L_HIT-1:0]                       hit_delay_q;
  logic           [         L_HIT-1:0][GAIN_CHANNEL_W-1:0] channel_delay_q;
  slk_gain_side_e [         L_HIT-1:0]                       side_delay_q;
  logic           [STROBE_DELAY-1:0]                       record_delay_q;
  logic           [STROBE_DELAY-1:0]                       frame_error_delay_q;
  logic           [              1:0]                       selected_delay_q;

  always_comb begin
    selected = record_done && tracking[record_channel] && class_mask[record_class]
        && (record_flags & flag_reject_mask) == '0;
    energy = WIDE_W'(record_energy);
    peak = WIDE_W'(channel_settings[record_channel].peak);
    half_width = wide_t'({32'd0, channel_settings[record_channel].half_width});
    if (energy >= peak - half_width && energy < peak) begin
      side = SIDE_LEFT;
    end else if (energy >= peak && energy < peak + half_width) begin
      side = SIDE_RIGHT;
    end else begin
      side = SIDE_OUT;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_delay_q <= '0;
      record_delay_q <= '0;
      frame_error_delay_q <= '0;
      selected_delay_q <= '0;
    end else begin
      hit_delay_q <= {hit_delay_q[L_HIT-2:0], selected};
      record_delay_q <= {record_delay_q[STROBE_DELAY-2:0], record_done && enable};
      frame_error_delay_q <= {frame_error_delay_q[STROBE_DELAY-2:0], frame_error && enable};
      selected_delay_q <= {selected_delay_q[0], hit_valid};
    end
  end

  always_ff @(posedge clk) begin
    channel_delay_q <= {channel_delay_q[L_HIT-2:0], record_channel};
    side_delay_q <= {side_delay_q[L_HIT-2:0], side};
  end

  // Ready follows the reset
  assert property (@(posedge clk) s_axis_tready == rst_n)
  else $error("input: s_axis_tready is not rst_n");

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled, and an attempt that
  // looks back needs the clocks it reads out of reset.

  // Framing
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> frame_state != 2'd3)
  else $error("input: illegal framing state");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !(record_done && frame_error))
  else $error("input: one beat both completes a record and breaks the framing");

  // Hits L_HIT clocks after the record
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> hit_valid == hit_delay_q[L_HIT-1])
  else $error("input: hit is %0d where the reference selection has %0d", hit_valid, hit_delay_q[L_HIT-1]);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && hit_valid |-> hit_channel == channel_delay_q[L_HIT-1])
  else $error("input: hit channel %0d is not the record's", hit_channel);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && hit_valid |-> hit_side == side_delay_q[L_HIT-1])
  else $error("input: hit side %0d where the exact compare gives %0d", hit_side, side_delay_q[L_HIT-1]);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && hit_valid |=> !hit_valid)
  else $error("input: hits in consecutive clocks");

  // Counter strobes L_COUNT - 1 clocks after the record
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> count_record == record_delay_q[STROBE_DELAY-1])
  else $error("input: record strobe does not match the enabled records");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> count_frame_error == frame_error_delay_q[STROBE_DELAY-1])
  else $error("input: frame error strobe does not match the enabled framing errors");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> count_selected == selected_delay_q[1])
  else $error("input: selected strobe is not the hit two clocks back");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && count_selected |-> count_record)
  else $error("input: selected strobe without a record strobe");

endmodule

bind slk_gain_input slk_gain_input_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tready(s_axis_tready),
    .enable(settings.enable),
    .tracking(settings.tracking),
    .class_mask(settings.global_settings.class_mask),
    .flag_reject_mask(settings.global_settings.flag_reject_mask),
    .channel_settings(settings.channel_settings),
    .frame_state(frame_state_q),
    .record_done(record_done),
    .frame_error(frame_error),
    .record_channel(first_channel_q),
    .record_class(first_class_q),
    .record_flags(first_flags_q),
    .record_energy(s_axis_tdata[GAIN_TOTAL_LSB-slk_pkg::BEAT_W+:ENERGY_W]),
    .hit_valid(hit.valid),
    .hit_channel(hit.channel),
    .hit_side(hit.side),
    .count_record(count.record),
    .count_selected(count.selected),
    .count_frame_error(count.frame_error)
);
