// Event merger checker

module slk_merger_checker
  import slk_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = NUM_CHANNELS_MAX,
    parameter int unsigned DEPTH = RECORD_DEPTH,
    parameter int unsigned TIME_WIDTH = TIME_W,
    parameter int unsigned L_RELEASE = L_REL,
    parameter int unsigned COUNT_W = 4,
    parameter int unsigned CHANNEL_INDEX_W = 4,
    parameter int unsigned OUT_COUNT_W = 2
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic      [     TIME_WIDTH-1:0]                    now,
    input logic                                               record_valid,
    input slk_time_t                                          record_ts,
    input logic      [      CHANNEL_W-1:0]                    record_channel,
    input logic                                               m_axis_tvalid,
    input logic                                               m_axis_tready,
    input logic      [         BEAT_W-1:0]                    m_axis_tdata,
    input logic                                               m_axis_tlast,
    input logic                                               drop_valid,
    input logic      [      CHANNEL_W-1:0]                    drop_channel,
    input logic                                               sent_valid,
    input logic      [      CHANNEL_W-1:0]                    sent_channel,
    input logic                                               empty,
    input logic                                               accept,
    input logic                                               pop,
    input logic      [CHANNEL_INDEX_W-1:0]                    pick_channel,
    input logic                                               refill_pending,
    input logic      [   NUM_CHANNELS-1:0][      COUNT_W-1:0] count,
    input logic      [    OUT_COUNT_W-1:0]                    out_count,
    input logic                                               out_read,
    input logic                                               beat,
    input logic      [   NUM_CHANNELS-1:0][$clog2(DEPTH)-1:0] read_slot,
    input logic      [   NUM_CHANNELS-1:0][$clog2(DEPTH)-1:0] write_slot,
    input logic      [   NUM_CHANNELS-1:0][   TIME_WIDTH-1:0] head_ts,
    input logic      [   NUM_CHANNELS-1:0][       FRAC_W-1:0] head_frac,
    input logic      [   NUM_CHANNELS-1:0]                    eligible,
    input logic                                               pick_valid
);

  localparam int unsigned MIN_SPACING = 17;
  localparam int unsigned TALLY_W = 32;
  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned HISTORY = 4;

  typedef logic [TIME_WIDTH-1:0] time_t;

  // Serial order of full keys
  function automatic logic key_before(
      input time_t a_ts, input logic [FRAC_W-1:0] a_frac, input logic [CHANNEL_W-1:0] a_channel,
      input time_t b_ts, input logic [FRAC_W-1:0] b_frac, input logic [CHANNEL_W-1:0] b_channel);
    time_t difference;
    difference = a_ts - b_ts;
    if (a_ts != b_ts) begin
      return difference[TIME_WIDTH-1];
    end
    if (a_frac != b_frac) begin
      return a_frac < b_frac;
    end
    return a_channel < b_channel;
  endfunction

  // Release rule: old enough and not too old at a given time
  function automatic logic releasable(input time_t at, input time_t ts);
    time_t age;
    age = at - ts;
    return age >= TIME_WIDTH'(L_RELEASE) && !age[TIME_WIDTH-1];
  endfunction

  // Keep the time base of the last few clocks
  time_t [HISTORY:0] past;

  always_ff @(posedge clk) begin
    past[HISTORY:1] <= past[HISTORY-1:0];
  end

  always_comb begin
    past[0] = now;
  end

  // Decode the arrival and the first beat
  time_t                     arrival_ts;
  time_t                     arrival_age;
  logic      [CHANNEL_W-1:0] arrival_channel;
  slk_time_t                 beat_time;
  time_t                     beat_ts;
  logic      [   FRAC_W-1:0] beat_frac;
  logic      [CHANNEL_W-1:0] beat_channel;
  logic                      first_beat;

  always_comb begin
    arrival_ts = record_ts[TIME_WIDTH-1:0];
    arrival_age = now - arrival_ts;
    arrival_channel = record_channel;
    beat_time = {m_axis_tdata[REC_TS_EXT_LSB+:TS_EXT_W], m_axis_tdata[REC_TS_LSB+:TS_W]};
    beat_ts = beat_time[TIME_WIDTH-1:0];
    beat_frac = m_axis_tdata[REC_FRAC_LSB+:FRAC_W];
    beat_channel = m_axis_tdata[REC_CHANNEL_LSB+:CHANNEL_W];
    first_beat = m_axis_tvalid && m_axis_tready && !m_axis_tlast;
  end

  // Observed history
  logic  [NUM_CHANNELS-1:0] arrived_q;
  time_t [NUM_CHANNELS-1:0] arrival_ts_q;
  logic  [NUM_CHANNELS-1:0] sent_any_q;
  time_t [NUM_CHANNELS-1:0] sent_ts_q;
  logic                     last_valid_q;
  time_t                    last_ts_q;
  logic  [      FRAC_W-1:0] last_frac_q;
  logic  [   CHANNEL_W-1:0] last_channel_q;
  logic                     second_beat_q;
  logic  [             1:0] reset_age_q;
  logic  [     TALLY_W-1:0] accepted_q;
  logic  [     TALLY_W-1:0] sent_q;
  logic  [     TALLY_W-1:0] held;
  logic                     drop_expected_q;
  logic  [   CHANNEL_W-1:0] drop_expected_channel_q;

  // Find a sync load, the only clock in which now does not count by one
  logic time_loaded;

  always_comb begin
    time_loaded = reset_age_q != '0 && now != past[1] + 1'b1;
  end

  always_comb begin
    held = TALLY_W'(out_count) + TALLY_W'(out_read);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      held += TALLY_W'(count[channel]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived_q <= '0;
      sent_any_q <= '0;
      last_valid_q <= 1'b0;
      second_beat_q <= 1'b0;
      reset_age_q <= '0;
      accepted_q <= '0;
      sent_q <= '0;
      drop_expected_q <= 1'b0;
    end else begin
      if (reset_age_q != 2'd3) begin
        reset_age_q <= reset_age_q + 2'd1;
      end

      // Forget the order history of the old time base
      if (time_loaded) begin
        arrived_q <= '0;
        sent_any_q <= '0;
        last_valid_q <= 1'b0;
      end

      if (record_valid) begin
        arrived_q[arrival_channel[CHANNEL_INDEX_W-1:0]] <= 1'b1;
        arrival_ts_q[arrival_channel[CHANNEL_INDEX_W-1:0]] <= arrival_ts;
      end
      if (first_beat) begin
        last_valid_q <= 1'b1;
        last_ts_q <= beat_ts;
        last_frac_q <= beat_frac;
        last_channel_q <= beat_channel;
        sent_any_q[beat_channel[CHANNEL_INDEX_W-1:0]] <= 1'b1;
        sent_ts_q[beat_channel[CHANNEL_INDEX_W-1:0]] <= beat_ts;
      end
      if (m_axis_tvalid && m_axis_tready) begin
        second_beat_q <= !second_beat_q;
      end
      accepted_q <= accepted_q + TALLY_W'(accept);
      sent_q <= sent_q + TALLY_W'(sent_valid);
      drop_expected_q <= record_valid && !accept;
      drop_expected_channel_q <= arrival_channel;
    end
  end

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled, and an attempt that
  // looks back needs the clocks it reads out of reset.

  // Source guarantees on the input
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && record_valid |-> {1'b0, record_channel} < (CHANNEL_W + 1)'(NUM_CHANNELS))
  else $error("merger input: channel %0d out of range", record_channel);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && record_valid |-> arrival_age < TIME_WIDTH'(L_RELEASE))
  else $error("merger input: record age %0d not below the release latency", arrival_age);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && record_valid && arrived_q[arrival_channel[CHANNEL_INDEX_W-1:0]]
      |-> (arrival_ts - arrival_ts_q[arrival_channel[CHANNEL_INDEX_W-1:0]]) >= TIME_WIDTH'(MIN_SPACING)
      && !key_before(
      arrival_ts, '0, '0, arrival_ts_q[arrival_channel[CHANNEL_INDEX_W-1:0]], '0, '0
  ))
  else
    $error(
        "merger input: channel %0d time stamps closer than %0d or out of order",
        arrival_channel,
        MIN_SPACING
    );

  // AXI4-Stream rules
  // Test rst_n itself as well, because the age counter holds no value before the first reset clock
  assert property (@(posedge clk) !rst_n || reset_age_q < 2'd2 |-> !m_axis_tvalid)
  else $error("merger: TVALID in reset or in the first clock after it");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ))
  else $error("merger: output changed while TREADY was low");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_axis_tvalid |-> m_axis_tlast == second_beat_q)
  else $error("merger: TLAST not on the second beat");

  // Output order
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && first_beat && last_valid_q |-> !key_before(
      beat_ts, beat_frac, beat_channel, last_ts_q, last_frac_q, last_channel_q
  ))
  else
    $error(
        "merger: key %0d.%0d ch %0d sent after %0d.%0d ch %0d",
        beat_ts,
        beat_frac,
        beat_channel,
        last_ts_q,
        last_frac_q,
        last_channel_q
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && first_beat && sent_any_q[beat_channel[CHANNEL_INDEX_W-1:0]]
      |-> key_before(
      sent_ts_q[beat_channel[CHANNEL_INDEX_W-1:0]], '0, '0, beat_ts, '0, '0
  ))
  else $error("merger: channel %0d left out of arrival order", beat_channel);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && first_beat |-> releasable(now, beat_ts))
  else $error("merger: record sent at age %0d", now - beat_ts);

  // Selection: eligibility is the release rule on the head two clocks back,
  // and a pick was releasable four clocks back with no held key before it
  logic                 pick_smallest;
  logic [CHANNEL_W-1:0] pick_number;

  always_comb begin
    pick_number = '0;
    pick_number[CHANNEL_INDEX_W-1:0] = pick_channel;
    pick_smallest = 1'b1;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (count[channel] != '0 && key_before(
              head_ts[channel],
              head_frac[channel],
              CHANNEL_W'(channel),
              head_ts[pick_channel],
              head_frac[pick_channel],
              pick_number
          )) begin
        pick_smallest = 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && pick_valid |-> count[pick_channel] != '0 && releasable(
      past[4], head_ts[pick_channel]
  ) && pick_smallest)
  else $error("merger: pick of channel %0d is not the smallest releasable head", pick_channel);

  // Conservation
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> accepted_q - sent_q == held)
  else $error("merger: %0d accepted, %0d sent, %0d held", accepted_q, sent_q, held);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !(accept && !record_valid))
  else $error("merger: accepted without an arrival");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n
      |-> drop_valid == drop_expected_q && (!drop_valid || drop_channel == drop_expected_channel_q))
  else $error("merger: drop report does not match the refused arrival");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> empty == (held == '0))
  else $error("merger: empty is %0d with %0d records held", empty, held);

  // Mark the queues that break each rule
  logic [NUM_CHANNELS-1:0] queue_overflow;
  logic [NUM_CHANNELS-1:0] queue_underflow;
  logic [NUM_CHANNELS-1:0] queue_filled_past;
  logic [NUM_CHANNELS-1:0] queue_pointers_off;
  logic [NUM_CHANNELS-1:0] queue_eligible_off;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      queue_overflow[channel] = count[channel] > COUNT_W'(DEPTH);
      queue_underflow[channel] = pop && pick_channel == CHANNEL_INDEX_W'(channel)
          && count[channel] == '0;
      queue_filled_past[channel] = accept
          && arrival_channel[CHANNEL_INDEX_W-1:0] == CHANNEL_INDEX_W'(channel)
          && count[channel] == COUNT_W'(DEPTH);
      queue_pointers_off[channel] = write_slot[channel] != read_slot[channel] + SLOT_W'(count[channel]);
      queue_eligible_off[channel] = eligible[channel]
          != (count[channel] != '0 && releasable(past[2], head_ts[channel]));
    end
  end

  // Queue bounds
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> queue_overflow == '0)
  else $error("merger: queues %b overflow", queue_overflow);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> queue_underflow == '0)
  else $error("merger: queues %b underflow", queue_underflow);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> queue_filled_past == '0)
  else $error("merger: record accepted into full queues %b", queue_filled_past);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> queue_pointers_off == '0)
  else $error("merger: queues %b pointers disagree with their counts", queue_pointers_off);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> queue_eligible_off == '0)
  else $error("merger: queues %b eligibility is not the release rule", queue_eligible_off);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> out_count <= OUT_COUNT_W'(2))
  else $error("merger: output stage overflow");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> out_count != '0 || !beat)
  else $error("merger: second beat pending with an empty output stage");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && out_read |-> out_count < OUT_COUNT_W'(2) || (sent_valid && m_axis_tlast))
  else $error("merger: record read into a full output stage");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !(pop && refill_pending))
  else $error("merger: record read and key refill in the same clock");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && sent_valid |-> sent_channel == last_channel_q)
  else
    $error(
        "merger: sent report names channel %0d, first beat had %0d", sent_channel, last_channel_q
    );

endmodule

bind slk_merger slk_merger_checker #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .DEPTH(DEPTH),
    .TIME_WIDTH(TIME_WIDTH),
    .L_RELEASE(L_RELEASE),
    .COUNT_W(COUNT_W),
    .CHANNEL_INDEX_W(CHANNEL_INDEX_W),
    .OUT_COUNT_W(OUT_COUNT_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .now(now),
    .record_valid(record_in.valid),
    .record_ts(record_in.payload.stamp.ts),
    .record_channel(record_in.payload.channel),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tlast(m_axis_tlast),
    .drop_valid(drop_valid),
    .drop_channel(drop_channel),
    .sent_valid(sent_valid),
    .sent_channel(sent_channel),
    .empty(empty),
    .accept(accept),
    .pop(pop),
    .pick_channel(pick_channel_q),
    .refill_pending(refill_pending_q),
    .count(count_q),
    .out_count(out_count_q),
    .out_read(out_read_q),
    .beat(beat_q),
    .read_slot(read_slot_q),
    .write_slot(write_slot_q),
    .head_ts(head_ts_q),
    .head_frac(head_frac_q),
    .eligible(eligible_q),
    .pick_valid(pick_valid_q)
);
