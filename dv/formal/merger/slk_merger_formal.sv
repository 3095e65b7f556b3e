// Event merger formal harness

module slk_merger_formal
  import slk_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned TIME_WIDTH = 8,
    parameter int unsigned L_RELEASE = 20,
    parameter bit CHECK_HANDSHAKE = 1'b1,
    parameter bit CHECK_ORDER = 1'b1,
    parameter bit CHECK_CHANNEL = 1'b1,
    parameter bit CHECK_COUNT = 1'b1,
    parameter bit CHECK_COVER = 1'b0
) (
    input logic                  clk,
    input logic                  arrival,
    input logic [           1:0] arrival_channel,
    input logic [TIME_WIDTH-1:0] arrival_age,
    input logic [           1:0] arrival_frac,
    input logic                  arrival_loss,
    input logic                  ready
);

  localparam int unsigned MIN_SPACING = 1;
  localparam int unsigned TAG_W = 5;
  localparam int unsigned TALLY_W = 5;
  localparam int unsigned HELD_MAX = DEPTH + 2;
  localparam int unsigned HALF = 1 << (TIME_WIDTH - 1);
  localparam int unsigned KEY_BITS = TIME_WIDTH + FRAC_W + 2 + TAG_W + 1;

  typedef logic [TIME_WIDTH-1:0] time_t;

  // Serial key order
  function automatic logic key_before(input time_t a_ts, input logic [FRAC_W-1:0] a_frac,
                                      input logic [1:0] a_channel, input time_t b_ts,
                                      input logic [FRAC_W-1:0] b_frac, input logic [1:0] b_channel);
    time_t difference;
    difference = a_ts - b_ts;
    if (a_ts != b_ts) return difference[TIME_WIDTH-1];
    if (a_frac != b_frac) return a_frac < b_frac;
    return a_channel < b_channel;
  endfunction

  // Reset in the first clock only
  logic  started_q = 1'b0;
  logic  rst_n;
  time_t now;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    now <= now + time_t'(1);
  end

  assign rst_n = started_q;

  // Build the arriving record with a per-channel tag in the ratio field
  logic [NUM_CHANNELS-1:0][TAG_W-1:0] tag_q;
  time_t arrival_ts;
  slk_record_if record_bus ();

  always_comb begin
    arrival_ts = now - arrival_age;
    record_bus.valid = arrival;
    record_bus.payload = '0;
    record_bus.payload.stamp.ts = TIME_W'(arrival_ts);
    record_bus.payload.stamp.frac = FRAC_W'(arrival_frac);
    record_bus.payload.channel = CHANNEL_W'(arrival_channel);
    record_bus.payload.ratio = RATIO_W'(tag_q[arrival_channel]);
    record_bus.payload.flags[FLAG_AFTER_LOSS] = arrival_loss;
  end

  logic m_axis_tvalid;
  logic [BEAT_W-1:0] m_axis_tdata;
  logic m_axis_tlast;
  logic drop_valid;
  logic [CHANNEL_W-1:0] drop_channel;
  logic sent_valid;
  logic [CHANNEL_W-1:0] sent_channel;
  slk_class_e sent_class;
  logic sent_pileup;
  logic empty;

  slk_merger #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .DEPTH(DEPTH),
      .TIME_WIDTH(TIME_WIDTH),
      .L_RELEASE(L_RELEASE)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .now(now),
      .record_in(record_bus),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(ready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .drop_valid(drop_valid),
      .drop_channel(drop_channel),
      .sent_valid(sent_valid),
      .sent_channel(sent_channel),
      .sent_class(sent_class),
      .sent_pileup(sent_pileup),
      .empty(empty)
  );

  // Source guarantees, with a spacing of one instead of 17 so the queues fill
  // within the proof depth
  logic [NUM_CHANNELS-1:0] arrived_q;
  time_t [NUM_CHANNELS-1:0] last_ts_q;
  time_t spacing;

  always_comb begin
    spacing = arrival_ts - last_ts_q[arrival_channel];
  end

  assume property (@(posedge clk) arrival_age < time_t'(L_RELEASE));
  assume property (@(posedge clk)
      !arrival || !arrived_q[arrival_channel] || (spacing >= time_t'(MIN_SPACING) && !spacing[TIME_WIDTH-1]));

  // Decode the output
  logic first_beat;
  time_t beat_ts;
  logic [FRAC_W-1:0] beat_frac;
  logic [1:0] beat_channel;
  logic [TAG_W-1:0] beat_tag;
  logic beat_loss;
  time_t beat_age;
  logic [KEY_BITS-1:0] beat_key;

  always_comb begin
    first_beat = m_axis_tvalid && ready && !m_axis_tlast;
    beat_ts = m_axis_tdata[REC_TS_LSB+:TIME_WIDTH];
    beat_frac = m_axis_tdata[REC_FRAC_LSB+:FRAC_W];
    beat_channel = m_axis_tdata[REC_CHANNEL_LSB+:2];
    beat_tag = m_axis_tdata[REC_RATIO_LSB+:TAG_W];
    beat_loss = m_axis_tdata[REC_FLAGS_LSB+FLAG_AFTER_LOSS];
    beat_age = now - beat_ts;
    beat_key = {beat_ts, beat_frac, beat_channel, beat_tag, beat_loss};
  end

  // Shadow state
  logic pending_q;
  logic [1:0] pending_channel_q;
  logic [TAG_W-1:0] pending_tag_q;
  logic pending_loss_q;
  logic [NUM_CHANNELS-1:0] loss_q;
  logic [NUM_CHANNELS-1:0][(1<<TAG_W)-1:0] expect_loss_q;
  logic [NUM_CHANNELS-1:0][TALLY_W-1:0] accepted_q;
  logic [NUM_CHANNELS-1:0][TALLY_W-1:0] sent_q;
  logic [NUM_CHANNELS-1:0] sent_any_q;
  logic [NUM_CHANNELS-1:0][TAG_W-1:0] sent_tag_q;
  logic last_valid_q;
  time_t last_ts_sent_q;
  logic [FRAC_W-1:0] last_frac_q;
  logic [1:0] last_channel_q;
  time_t last_age_q;
  logic stalled_q;
  logic [KEY_BITS-1:0] stalled_key_q;
  logic stalled_last_q;
  logic second_beat_q;
  logic [1:0] reset_age_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived_q <= '0;
      tag_q <= '0;
      pending_q <= 1'b0;
      loss_q <= '0;
      accepted_q <= '0;
      sent_q <= '0;
      sent_any_q <= '0;
      last_valid_q <= 1'b0;
      stalled_q <= 1'b0;
      second_beat_q <= 1'b0;
      reset_age_q <= '0;
    end else begin
      if (reset_age_q != 2'd3) reset_age_q <= reset_age_q + 2'd1;

      // Record arrivals
      if (arrival) begin
        arrived_q[arrival_channel] <= 1'b1;
        last_ts_q[arrival_channel] <= arrival_ts;
        tag_q[arrival_channel] <= tag_q[arrival_channel] + TAG_W'(1);
      end
      pending_q <= arrival;
      pending_channel_q <= arrival_channel;
      pending_tag_q <= tag_q[arrival_channel];
      pending_loss_q <= arrival_loss;

      // Settle the previous arrival from the drop report
      if (pending_q) begin
        if (drop_valid) begin
          loss_q[pending_channel_q] <= 1'b1;
        end else begin
          loss_q[pending_channel_q] <= 1'b0;
          accepted_q[pending_channel_q] <= accepted_q[pending_channel_q] + TALLY_W'(1);
          expect_loss_q[pending_channel_q][pending_tag_q] <= pending_loss_q
              || loss_q[pending_channel_q];
        end
      end

      // Record what left
      if (first_beat) begin
        last_valid_q <= 1'b1;
        last_ts_sent_q <= beat_ts;
        last_frac_q <= beat_frac;
        last_channel_q <= beat_channel;
        last_age_q <= beat_age;
        sent_any_q[beat_channel] <= 1'b1;
        sent_tag_q[beat_channel] <= beat_tag;
        sent_q[beat_channel] <= sent_q[beat_channel] + TALLY_W'(1);
      end else if (last_age_q != time_t'(HALF - 1)) begin
        last_age_q <= last_age_q + time_t'(1);
      end
      stalled_q <= m_axis_tvalid && !ready;
      stalled_key_q <= beat_key;
      stalled_last_q <= m_axis_tlast;
      if (m_axis_tvalid && ready) second_beat_q <= !second_beat_q;
    end
  end

  // Output handshake
  if (CHECK_HANDSHAKE) begin : gen_handshake
    assert property (@(posedge clk) reset_age_q > 2'd1 || !m_axis_tvalid);
    assert property (@(posedge clk)
        !rst_n || !stalled_q || (m_axis_tvalid && beat_key == stalled_key_q
        && m_axis_tlast == stalled_last_q));
    assert property (@(posedge clk) !rst_n || !m_axis_tvalid || m_axis_tlast == second_beat_q);
  end

  // Release rule and key order
  if (CHECK_ORDER) begin : gen_order
    assert property (@(posedge clk)
        !rst_n || !first_beat || (beat_age >= time_t'(L_RELEASE) && beat_age < time_t'(HALF)));
    assert property (@(posedge clk)
        !rst_n || !first_beat || !last_valid_q || last_age_q == time_t'(HALF - 1)
        || !key_before(
        beat_ts, beat_frac, beat_channel, last_ts_sent_q, last_frac_q, last_channel_q
    ));
  end

  // Per-channel order and the after-loss flag
  if (CHECK_CHANNEL) begin : gen_channel_order
    assert property (@(posedge clk)
        !rst_n || !first_beat || !sent_any_q[beat_channel]
        || (beat_tag - sent_tag_q[beat_channel] != '0
        && !(beat_tag - sent_tag_q[beat_channel] >= TAG_W'(1 << (TAG_W - 1)))));

    assert property (@(posedge clk)
        !rst_n || !first_beat || beat_loss == expect_loss_q[beat_channel][beat_tag]);
  end

  // Conservation and drop reports
  if (CHECK_COUNT) begin : gen_count
    for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_channel
      assert property (@(posedge clk)
          !rst_n || accepted_q[channel] - sent_q[channel] <= TALLY_W'(HELD_MAX));
      assert property (@(posedge clk)
          !rst_n || !empty || pending_q || accepted_q[channel] == sent_q[channel]);
      assert property (@(posedge clk)
          !rst_n || !first_beat || beat_channel != 2'(channel)
          || accepted_q[channel] != sent_q[channel]);
    end

    assert property (@(posedge clk)
        !rst_n || !drop_valid || (pending_q && drop_channel == CHANNEL_W'(pending_channel_q)));
  end

  // Reach drops, a refilled queue and an after-loss record within the depth
  if (CHECK_COVER) begin : gen_cover
    cover property (@(posedge clk) rst_n && drop_valid);
    cover property (@(posedge clk) rst_n && first_beat && beat_loss && !arrival_loss);
    cover property (@(posedge clk)
        rst_n && first_beat && sent_any_q[beat_channel]
        && accepted_q[beat_channel] - sent_q[beat_channel] >= TALLY_W'(3));
  end

endmodule
