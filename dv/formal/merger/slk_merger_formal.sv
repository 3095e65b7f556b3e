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
    parameter bit CHECK_STATE = 1'b1,
    parameter bit CHECK_COVER = 1'b0,
    parameter bit FREE_STEP = 1'b1
) (
    input logic                  clk,
    input logic [           1:0] step,
    input logic                  arrival,
    input logic [           1:0] arrival_channel,
    input logic [TIME_WIDTH-1:0] arrival_age,
    input logic [           1:0] arrival_frac,
    input logic                  arrival_loss,
    input logic                  ready
);

  localparam int unsigned TAG_W = 5;
  localparam int unsigned TALLY_W = 5;
  localparam int unsigned HELD_MAX = DEPTH + 2;
  localparam int unsigned HALF = 1 << (TIME_WIDTH - 1);
  localparam int unsigned KEY_BITS = TIME_WIDTH + FRAC_W + 2 + TAG_W + 1;
  localparam int unsigned HISTORY = 4;
  localparam int unsigned CHANNEL_INDEX_W = $clog2(NUM_CHANNELS);
  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned ADDRESS_W = CHANNEL_INDEX_W + SLOT_W;
  localparam int unsigned GROUP_SIZE = 4;
  localparam int unsigned NUM_GROUPS = NUM_CHANNELS / GROUP_SIZE;

  typedef logic [TIME_WIDTH-1:0] time_t;
  typedef logic [FRAC_W-1:0] frac_t;
  typedef logic [CHANNEL_W-1:0] channel_t;

  // Serial key order
  function automatic logic key_before(input time_t a_ts, input frac_t a_frac,
                                      input channel_t a_channel, input time_t b_ts,
                                      input frac_t b_frac, input channel_t b_channel);
    time_t difference;
    difference = a_ts - b_ts;
    if (a_ts != b_ts) return difference[TIME_WIDTH-1];
    if (a_frac != b_frac) return a_frac < b_frac;
    return a_channel < b_channel;
  endfunction

  // Age test of the release rule against a past time
  function automatic logic releasable(input time_t at, input time_t ts);
    time_t age;
    age = at - ts;
    return age >= time_t'(L_RELEASE) && age < time_t'(HALF);
  endfunction

  // Whether an age still lies inside the window after the next step
  function automatic logic stays_inside(input time_t age, input logic [1:0] advance);
    return {1'b0, age} + (TIME_WIDTH + 1)'(advance) < (TIME_WIDTH + 1)'(HALF);
  endfunction

  // Reset in the first clock only
  logic started_q = 1'b0;
  logic rst_n;
  time_t now;
  logic [HISTORY-1:0][1:0] step_q;
  time_t [HISTORY:0] past;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    now <= now + time_t'(step);
    step_q <= {step_q[HISTORY-2:0], step};
  end

  // Rebuild the time of the last few clocks from the steps
  always_comb begin
    past[0] = now;
    for (int back = 1; back <= HISTORY; back++) begin
      past[back] = past[back-1] - time_t'(step_q[back-1]);
    end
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

  // Look into the merger's queues, selection and output stage
  logic [NUM_CHANNELS-1:0][COUNT_W-1:0] count;
  logic [NUM_CHANNELS-1:0][SLOT_W-1:0] read_slot;
  logic [NUM_CHANNELS-1:0][SLOT_W-1:0] write_slot;
  time_t [NUM_CHANNELS-1:0] head_ts;
  frac_t [NUM_CHANNELS-1:0] head_frac;
  time_t [NUM_CHANNELS-1:0] next_ts;
  frac_t [NUM_CHANNELS-1:0] next_frac;
  time_t [NUM_CHANNELS-1:0][DEPTH-1:0] queue_ts;
  frac_t [NUM_CHANNELS-1:0][DEPTH-1:0] queue_frac;
  channel_t [NUM_CHANNELS-1:0][DEPTH-1:0] queue_channel;
  time_t [NUM_CHANNELS-1:0] tail_ts;
  logic [NUM_CHANNELS-1:0] refilling;
  logic [CHANNEL_INDEX_W-1:0] refill_channel;
  logic [2:0][RECORD_W-1:0] stage_word;
  logic [2:0] stage_valid;
  logic [2:0] stage_held;
  time_t [2:0] stage_ts;
  frac_t [2:0] stage_frac;
  channel_t [2:0] stage_channel;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      count[channel] = u_dut.count_q[channel];
      read_slot[channel] = u_dut.read_slot_q[channel];
      write_slot[channel] = u_dut.write_slot_q[channel];
      head_ts[channel] = u_dut.head_ts_q[channel];
      head_frac[channel] = u_dut.head_frac_q[channel];
      next_ts[channel] = u_dut.next_ts_q[channel];
      next_frac[channel] = u_dut.next_frac_q[channel];
      tail_ts[channel] = '0;
      for (int slot = 0; slot < DEPTH; slot++) begin
        logic [RECORD_W-1:0] word;
        word = u_dut.u_store.memory[{
          CHANNEL_INDEX_W'(channel), SLOT_W'(read_slot[channel]+SLOT_W'(slot))
        }];
        queue_ts[channel][slot] = word[REC_TS_LSB+:TIME_WIDTH];
        queue_frac[channel][slot] = word[REC_FRAC_LSB+:FRAC_W];
        queue_channel[channel][slot] = word[REC_CHANNEL_LSB+:CHANNEL_W];
        if (count[channel] == COUNT_W'(slot + 1)) tail_ts[channel] = queue_ts[channel][slot];
      end
    end

    // A key refill in flight leaves the second key stale for two clocks
    refill_channel = u_dut.refill_address_q[ADDRESS_W-1-:CHANNEL_INDEX_W];
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      refilling[channel] = (u_dut.refill_pending_q
          && refill_channel == CHANNEL_INDEX_W'(channel))
          || (u_dut.refill_return_q && u_dut.refill_channel_q == CHANNEL_INDEX_W'(channel));
    end

    // List the output stage in sending order, the RAM read last
    stage_word[0] = u_dut.out_record_q[u_dut.out_head_q];
    stage_word[1] = u_dut.out_record_q[!u_dut.out_head_q];
    stage_word[2] = u_dut.ram_read_data;
    stage_valid[0] = u_dut.out_count_q != '0;
    stage_valid[1] = u_dut.out_count_q == 2'd2;
    stage_valid[2] = u_dut.out_read_q;
    stage_held = stage_valid & {2'b11, !u_dut.beat_q};
    for (int entry = 0; entry < 3; entry++) begin
      stage_ts[entry] = stage_word[entry][REC_TS_LSB+:TIME_WIDTH];
      stage_frac[entry] = stage_word[entry][REC_FRAC_LSB+:FRAC_W];
      stage_channel[entry] = stage_word[entry][REC_CHANNEL_LSB+:CHANNEL_W];
    end
  end

  // Source guarantees
  logic  [NUM_CHANNELS-1:0] arrived_q;
  logic  [NUM_CHANNELS-1:0] recent_q;
  time_t [NUM_CHANNELS-1:0] last_ts_q;

  always_comb assume (arrival_age < time_t'(L_RELEASE));
  always_comb assume (FREE_STEP || step == 2'd1);
  always_comb
    assume (
      !arrival || !recent_q[arrival_channel] || arrival_age < now - last_ts_q[arrival_channel]);

  // Time stops rather than carry a held record to half the time range. The
  // block's 64-bit time base never gets there.
  logic time_may_step;

  always_comb begin
    time_may_step = 1'b1;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (count[channel] != '0 && !stays_inside(now - head_ts[channel], step)) begin
        time_may_step = 1'b0;
      end
    end
    for (int entry = 0; entry < 3; entry++) begin
      if (stage_valid[entry] && !stays_inside(now - stage_ts[entry], step)) time_may_step = 1'b0;
    end
  end

  always_comb assume (!rst_n || time_may_step);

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
  logic last_live_q;
  time_t last_ts_sent_q;
  logic [FRAC_W-1:0] last_frac_q;
  logic [1:0] last_channel_q;
  logic stalled_q;
  logic [KEY_BITS-1:0] stalled_key_q;
  logic stalled_last_q;
  logic second_beat_q;
  logic [1:0] reset_age_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived_q <= '0;
      recent_q <= '0;
      tag_q <= '0;
      pending_q <= 1'b0;
      loss_q <= '0;
      accepted_q <= '0;
      sent_q <= '0;
      sent_any_q <= '0;
      last_live_q <= 1'b0;
      stalled_q <= 1'b0;
      second_beat_q <= 1'b0;
      reset_age_q <= '0;
    end else begin
      if (reset_age_q != 2'd3) reset_age_q <= reset_age_q + 2'd1;

      // Record arrivals and forget those older than half the range
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        recent_q[channel] <= recent_q[channel] && stays_inside(now - last_ts_q[channel], step);
      end
      if (arrival) begin
        arrived_q[arrival_channel] <= 1'b1;
        recent_q[arrival_channel] <= 1'b1;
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

      // Record what left, as long as it stays comparable
      last_live_q <= last_live_q && stays_inside(now - last_ts_sent_q, step);
      if (first_beat) begin
        last_live_q <= stays_inside(beat_age, step);
        last_ts_sent_q <= beat_ts;
        last_frac_q <= beat_frac;
        last_channel_q <= beat_channel;
        sent_any_q[beat_channel] <= 1'b1;
        sent_tag_q[beat_channel] <= beat_tag;
        sent_q[beat_channel] <= sent_q[beat_channel] + TALLY_W'(1);
      end
      stalled_q <= m_axis_tvalid && !ready;
      stalled_key_q <= beat_key;
      stalled_last_q <= m_axis_tlast;
      if (m_axis_tvalid && ready) second_beat_q <= !second_beat_q;
    end
  end

  // Output handshake
  if (CHECK_HANDSHAKE) begin : gen_handshake
    always_comb assert (reset_age_q > 2'd1 || !m_axis_tvalid);
    always_comb
      assert (
        !rst_n || !stalled_q || (m_axis_tvalid && beat_key == stalled_key_q
        && m_axis_tlast == stalled_last_q));
    always_comb assert (!rst_n || !m_axis_tvalid || m_axis_tlast == second_beat_q);
  end

  // Release rule and key order
  if (CHECK_ORDER) begin : gen_order
    always_comb
      assert (
        !rst_n || !first_beat || (beat_age >= time_t'(L_RELEASE) && beat_age < time_t'(HALF)));
    always_comb
      assert (!rst_n || !first_beat || !last_live_q || !key_before(
          beat_ts,
          beat_frac,
          CHANNEL_W'(beat_channel),
          last_ts_sent_q,
          last_frac_q,
          CHANNEL_W'(last_channel_q)
      ));
  end

  // Per-channel order and the after-loss flag
  if (CHECK_CHANNEL) begin : gen_channel_order
    always_comb
      assert (
        !rst_n || !first_beat || !sent_any_q[beat_channel]
        || (beat_tag - sent_tag_q[beat_channel] != '0
        && !(beat_tag - sent_tag_q[beat_channel] >= TAG_W'(1 << (TAG_W - 1)))));

    always_comb
      assert (!rst_n || !first_beat || beat_loss == expect_loss_q[beat_channel][beat_tag]);
  end

  // Conservation and drop reports
  logic [NUM_CHANNELS-1:0][TALLY_W-1:0] settling;
  logic [NUM_CHANNELS-1:0][TALLY_W-1:0] held;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      settling[channel] = TALLY_W'(pending_q && !drop_valid && pending_channel_q == 2'(channel));
      held[channel] = TALLY_W'(count[channel]);
      for (int entry = 0; entry < 3; entry++) begin
        held[channel] += TALLY_W'(stage_held[entry] && stage_channel[entry] == CHANNEL_W'(channel));
      end
    end
  end

  if (CHECK_COUNT) begin : gen_count
    for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_channel
      always_comb assert (!rst_n || accepted_q[channel] - sent_q[channel] <= TALLY_W'(HELD_MAX));
      always_comb assert (!rst_n || !empty || pending_q || accepted_q[channel] == sent_q[channel]);
      always_comb
        assert (
          !rst_n || !first_beat || beat_channel != 2'(channel)
          || accepted_q[channel] != sent_q[channel]);
    end

    always_comb
      assert (
        !rst_n || !drop_valid || (pending_q && drop_channel == CHANNEL_W'(pending_channel_q)));
  end

  // Invariants that make the properties above inductive
  if (CHECK_STATE) begin : gen_state
    always_comb
      assert (
        !rst_n || (u_dut.now_q == past[1]
        && u_dut.release_q == past[1] - time_t'(L_RELEASE)));

    // Reset clears the pipeline in order
    always_comb
      assert (
        !rst_n || reset_age_q != 2'd0 || (u_dut.group_found_q == '0 && !u_dut.pick_valid_q
        && !u_dut.out_read_q && u_dut.out_count_q == '0));
    always_comb
      assert (
        !rst_n || reset_age_q != 2'd1 || (!u_dut.pick_valid_q
        && !u_dut.out_read_q && u_dut.out_count_q == '0));
    always_comb assert (!rst_n || second_beat_q == u_dut.beat_q);

    // Output stage occupancy
    always_comb assert (!rst_n || u_dut.out_count_q <= 2'd2);
    always_comb assert (!rst_n || !u_dut.out_read_q || u_dut.out_count_q <= 2'd1);
    always_comb assert (!rst_n || u_dut.out_count_q != '0 || !u_dut.beat_q);

    // The last key sent was released, so it is older than any arrival
    always_comb
      assert (
        !rst_n || !last_live_q || (now - last_ts_sent_q >= time_t'(L_RELEASE)
        && now - last_ts_sent_q < time_t'(HALF)));

    // Refill bookkeeping
    always_comb
      assert (
        !rst_n || !u_dut.refill_pending_q || (u_dut.out_read_q && !u_dut.refill_return_q
        && !u_dut.pick_valid_q && u_dut.group_found_q == '0
        && count[refill_channel] >= COUNT_W'(2)
        && u_dut.refill_address_q[SLOT_W-1:0] == read_slot[refill_channel] + SLOT_W'(1)));
    always_comb
      assert (
        !rst_n || !u_dut.refill_return_q || (!u_dut.out_read_q && !u_dut.pick_valid_q
        && count[u_dut.refill_channel_q] >= COUNT_W'(2)
        && stage_ts[2] == queue_ts[u_dut.refill_channel_q][1]
        && stage_frac[2] == queue_frac[u_dut.refill_channel_q][1]));

    // Queues: pointers, key mirrors, channel, order and age
    for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_queue
      always_comb
        assert (
          !rst_n || (count[channel] <= COUNT_W'(DEPTH)
          && write_slot[channel] == read_slot[channel] + SLOT_W'(count[channel])));
      always_comb
        assert (
          !rst_n || count[channel] == '0 || (head_ts[channel] == queue_ts[channel][0]
          && head_frac[channel] == queue_frac[channel][0]));
      always_comb
        assert (
          !rst_n || count[channel] < COUNT_W'(2) || refilling[channel]
          || (next_ts[channel] == queue_ts[channel][1]
          && next_frac[channel] == queue_frac[channel][1]));
      for (genvar slot = 0; slot < DEPTH; slot++) begin : gen_slot
        always_comb
          assert (
            !rst_n || count[channel] <= COUNT_W'(slot)
            || queue_channel[channel][slot] == CHANNEL_W'(channel));
        if (slot + 1 < DEPTH) begin : gen_pair
          always_comb
            assert (
              !rst_n || count[channel] <= COUNT_W'(slot + 1)
              || now - queue_ts[channel][slot] > now - queue_ts[channel][slot+1]);
        end
      end
      always_comb assert (!rst_n || count[channel] == '0 || now - head_ts[channel] < time_t'(HALF));
      always_comb
        assert (
          !rst_n || count[channel] == '0 || (recent_q[channel]
          && now - tail_ts[channel] >= now - last_ts_q[channel]));
      always_comb assert (!rst_n || !recent_q[channel] || now - last_ts_q[channel] < time_t'(HALF));

      // Nothing held precedes what has been sent
      always_comb
        assert (!rst_n || count[channel] == '0 || !last_live_q || !key_before(
            head_ts[channel],
            head_frac[channel],
            CHANNEL_W'(channel),
            last_ts_sent_q,
            last_frac_q,
            CHANNEL_W'(last_channel_q)
        ));

      // The output stage holds nothing after a queued key
      for (genvar entry = 0; entry < 3; entry++) begin : gen_stage
        always_comb
          assert (!rst_n || count[channel] == '0 || !stage_valid[entry] || !key_before(
              head_ts[channel],
              head_frac[channel],
              CHANNEL_W'(channel),
              stage_ts[entry],
              stage_frac[entry],
              stage_channel[entry]
          ));
      end

      // Eligibility is the release rule on the head two clocks back
      always_comb
        assert (!rst_n || u_dut.eligible_q[channel] == (count[channel] != '0 && releasable(
            past[2], head_ts[channel]
        )));

      // Conservation
      always_comb
        assert (
          !rst_n || accepted_q[channel] + settling[channel] - sent_q[channel] == held[channel]);
    end

    // Output stage: in key order, released, from a real channel
    for (genvar entry = 0; entry < 3; entry++) begin : gen_stage
      always_comb
        assert (
          !rst_n || !stage_valid[entry] || (stage_channel[entry] < CHANNEL_W'(NUM_CHANNELS)
          && now - stage_ts[entry] >= time_t'(L_RELEASE)
          && now - stage_ts[entry] < time_t'(HALF)));
      always_comb
        assert (!rst_n || !stage_valid[entry] || !last_live_q || !key_before(
            stage_ts[entry],
            stage_frac[entry],
            stage_channel[entry],
            last_ts_sent_q,
            last_frac_q,
            CHANNEL_W'(last_channel_q)
        ));
    end
    always_comb
      assert (!rst_n || !stage_valid[1] || !key_before(
          stage_ts[1], stage_frac[1], stage_channel[1], stage_ts[0], stage_frac[0], stage_channel[0]
      ));
    always_comb
      assert (!rst_n || !stage_valid[2] || !stage_valid[0] || !key_before(
          stage_ts[2], stage_frac[2], stage_channel[2], stage_ts[0], stage_frac[0], stage_channel[0]
      ));

    // Group winners: found exactly when a head was releasable three clocks
    // back, and no smaller releasable key in the group
    for (genvar group = 0; group < NUM_GROUPS; group++) begin : gen_group
      logic [CHANNEL_INDEX_W-1:0] winner;
      logic found;
      logic smallest;

      always_comb begin
        winner = CHANNEL_INDEX_W'(group * GROUP_SIZE) + CHANNEL_INDEX_W'(u_dut.group_index_q[group]);
        found = 1'b0;
        smallest = 1'b1;
        for (int member = 0; member < GROUP_SIZE; member++) begin
          if (count[group*GROUP_SIZE+member] != '0 && releasable(
                  past[3], head_ts[group*GROUP_SIZE+member]
              )) begin
            found = 1'b1;
            if (key_before(
                    head_ts[group*GROUP_SIZE+member],
                    head_frac[group*GROUP_SIZE+member],
                    CHANNEL_W'(group * GROUP_SIZE + member),
                    head_ts[winner],
                    head_frac[winner],
                    CHANNEL_W'(winner)
                )) begin
              smallest = 1'b0;
            end
          end
        end
      end

      always_comb assert (!rst_n || u_dut.group_found_q[group] == (!u_dut.out_read_q && found));
      always_comb
        assert (!rst_n || !u_dut.group_found_q[group] || (count[winner] != '0 && releasable(
            past[3], head_ts[winner]
        ) && smallest && u_dut.group_ts_q[group] == head_ts[winner] &&
            u_dut.group_frac_q[group] == head_frac[winner]));
    end

    // The pick was releasable four clocks back and no held key precedes it
    logic pick_smallest;

    always_comb begin
      pick_smallest = 1'b1;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (count[channel] != '0 && key_before(
                head_ts[channel],
                head_frac[channel],
                CHANNEL_W'(channel),
                head_ts[u_dut.pick_channel_q],
                head_frac[u_dut.pick_channel_q],
                CHANNEL_W'(u_dut.pick_channel_q)
            )) begin
          pick_smallest = 1'b0;
        end
      end
    end

    always_comb
      assert (
        !rst_n || !u_dut.pick_valid_q || (!u_dut.out_read_q
        && count[u_dut.pick_channel_q] != '0
        && releasable(
          past[4], head_ts[u_dut.pick_channel_q]
      ) && pick_smallest));
  end

  // Reach drops, a refilled queue and an after-loss record within the depth
  if (CHECK_COVER) begin : gen_cover
    always_comb cover (rst_n && drop_valid);
    always_comb cover (rst_n && first_beat && beat_loss && !arrival_loss);
    always_comb
      cover (
        rst_n && first_beat && sent_any_q[beat_channel]
        && accepted_q[beat_channel] - sent_q[beat_channel] >= TALLY_W'(3));
  end

endmodule
