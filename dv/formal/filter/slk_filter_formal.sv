// Filter record path formal harness

module slk_filter_formal
  import slk_filter_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 3,
    parameter int unsigned BOUND = 7,
    parameter bit CHECK_PATH = 1'b1,
    parameter bit CHECK_CREDIT = 1'b1,
    parameter bit CHECK_MASTER = 1'b1,
    parameter bit CHECK_PROGRESS = 1'b1,
    parameter bit CHECK_INVARIANTS = 1'b1,
    parameter bit CHECK_COVER = 1'b0
) (
    input logic                     clk,
    input logic                     reset_request,
    input logic                     s_axis_tvalid,
    input logic [FILTER_BEAT_W-1:0] s_axis_tdata,
    input logic                     s_axis_tlast,
    input logic                     m_axis_tready,
    input logic                     enable,
    input logic                     drop,
    input logic                     tag_crosstalk,
    input logic                     tag_vetoed
);

  // Each beat carries the index of its record in its low bits and a watch mark above them
  localparam int unsigned TAG_W = 4;
  localparam int unsigned MARK_BIT = TAG_W;
  localparam int unsigned JUDGE_STAGES = L_JUDGE - 1;
  localparam int unsigned QUEUE_DEPTH = FIFO_DEPTH + 1;
  localparam int unsigned INDEX_W = $clog2(FIFO_DEPTH);
  localparam int unsigned QUEUE_INDEX_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned TALLY_W = 8;
  localparam int unsigned AGE_W = $clog2(BOUND + 2);
  localparam int unsigned CROSSTALK_BIT = slk_pkg::REC_FLAGS_LSB + FLAG_CROSSTALK;
  localparam int unsigned VETOED_BIT = slk_pkg::REC_FLAGS_LSB + FLAG_VETOED;

  // Framing states of the input unit
  localparam logic [1:0] FRAME_FIRST = 2'd0;
  localparam logic [1:0] FRAME_SECOND = 2'd1;
  localparam logic [1:0] FRAME_RESYNC = 2'd2;

  // Watch states of the one record whose every bit is followed
  localparam logic [1:0] WATCH_IDLE = 2'd0;
  localparam logic [1:0] WATCH_HELD = 2'd1;
  localparam logic [1:0] WATCH_LIVE = 2'd2;
  localparam logic [1:0] WATCH_DONE = 2'd3;

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [TALLY_W-1:0] tally_t;
  typedef logic [QUEUE_INDEX_W-1:0] queue_index_t;

  // Step an index round the reference queue
  function automatic queue_index_t next_slot(input queue_index_t index);
    return index == queue_index_t'(QUEUE_DEPTH - 1) ? '0 : index + queue_index_t'(1);
  endfunction

  // Reset in the first clock and whenever asked
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_request;

  // Units: the input and the output, with the judge's pipeline in between
  slk_filter_config_if settings ();
  slk_filter_record_if records ();
  slk_filter_verdict_if verdicts ();
  slk_filter_credit_if credit ();
  slk_filter_count_if count ();
  slk_filter_status_if status ();

  logic                     s_axis_tready;
  logic                     m_axis_tvalid;
  logic [FILTER_BEAT_W-1:0] m_axis_tdata;
  logic                     m_axis_tlast;

  assign settings.enable = enable;

  slk_filter_input u_input (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .settings(settings.input_unit),
      .records(records.source),
      .credit(credit.input_unit),
      .count(count.input_unit),
      .status(status.input_unit)
  );

  // Stand in for the judge
  // The judge task proves that the judge gives each record's verdict L_JUDGE - 1 clocks after
  // the record port with the record unchanged. The verdict itself is left free here, because
  // no property of the record path depends on it.
  logic [JUDGE_STAGES-1:0]                      stage_valid_q;
  logic [JUDGE_STAGES-1:0][FILTER_RECORD_W-1:0] stage_record_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[JUDGE_STAGES-2:0], records.valid};
    end
    stage_record_q <= {stage_record_q[JUDGE_STAGES-2:0], records.record};
  end

  assign verdicts.valid = stage_valid_q[JUDGE_STAGES-1];
  assign verdicts.record = stage_record_q[JUDGE_STAGES-1];
  assign verdicts.drop = drop;
  assign verdicts.tag_crosstalk = tag_crosstalk;
  assign verdicts.tag_vetoed = tag_vetoed;

  slk_filter_output #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_output (
      .clk(clk),
      .rst_n(rst_n),
      .verdicts(verdicts.output_unit),
      .credit(credit.output_unit),
      .count(count.output_unit),
      .status(status.output_unit),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast)
  );

  // Frame the beats at the port
  logic                     beat;
  logic                     take;
  logic                     discard;
  logic                     complete;
  logic                     held_q;
  logic                     resync_q;
  logic [FILTER_BEAT_W-1:0] first_q;
  logic                     complete_q;
  logic                     first_clock_q;

  always_comb begin
    beat = s_axis_tvalid && s_axis_tready;
    take = beat && !held_q && !resync_q && !s_axis_tlast;
    discard = beat && held_q && !s_axis_tlast;
    complete = beat && held_q && s_axis_tlast;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      resync_q <= 1'b0;
      complete_q <= 1'b0;
    end else begin
      if (beat) begin
        held_q   <= take;
        resync_q <= discard || (resync_q && !s_axis_tlast);
      end
      complete_q <= complete;
    end
    if (take) first_q <= s_axis_tdata;
    first_clock_q <= !rst_n;
  end

  // Count the records framed, judged and kept
  tag_t         arrived_q;
  tag_t         judged_q;
  tag_t         queue_q     [QUEUE_DEPTH];
  queue_index_t head_q;
  queue_index_t tail_q;
  tally_t       stored_q;
  tally_t       stored_next;
  tally_t       pipeline;
  tally_t       occupied;
  logic         store;
  logic         transfer;
  logic         sent;
  logic         second_q;

  always_comb begin
    store = verdicts.valid && !verdicts.drop;
    transfer = m_axis_tvalid && m_axis_tready;
    sent = transfer && m_axis_tlast;
    stored_next = stored_q + tally_t'(store) - tally_t'(sent);
    pipeline = tally_t'(records.valid) + tally_t'(stage_valid_q[0]) + tally_t'(stage_valid_q[1])
        + tally_t'(stage_valid_q[2]);
    occupied = tally_t'(held_q) + pipeline + stored_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived_q <= '0;
      judged_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      stored_q <= '0;
      second_q <= 1'b0;
    end else begin
      if (complete) arrived_q <= arrived_q + tag_t'(1);
      if (verdicts.valid) judged_q <= judged_q + tag_t'(1);
      if (store) tail_q <= next_slot(tail_q);
      if (sent) head_q <= next_slot(head_q);
      stored_q <= stored_next;
      if (transfer) second_q <= !second_q;
    end
    if (store) queue_q[tail_q] <= judged_q;
  end

  // Give every beat the index of the record it belongs to
  always_comb begin
    if (s_axis_tvalid) assume (s_axis_tdata[TAG_W-1:0] == arrived_q);
  end

  // Follow one record chosen by the mark on its beats
  logic [                1:0] watch_q;
  logic [FILTER_RECORD_W-1:0] watch_record_q;
  logic                       watch_stored_q;
  logic [          AGE_W-1:0] watch_age_q;
  logic                       watch_ready_q;
  logic                       watch_verdict;
  logic                       watch_sent;

  always_comb begin
    if (take && s_axis_tdata[MARK_BIT]) assume (watch_q == WATCH_IDLE);
    if (complete) assume (s_axis_tdata[MARK_BIT] == (watch_q == WATCH_HELD));
    watch_verdict = watch_q == WATCH_LIVE && !watch_stored_q && verdicts.valid
        && verdicts.record[MARK_BIT];
    watch_sent = watch_q == WATCH_LIVE && sent && m_axis_tdata[MARK_BIT];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_q <= WATCH_IDLE;
      watch_stored_q <= 1'b0;
      watch_age_q <= '0;
      watch_ready_q <= 1'b0;
    end else begin
      case (watch_q)
        WATCH_IDLE: if (take && s_axis_tdata[MARK_BIT]) watch_q <= WATCH_HELD;
        WATCH_HELD: begin
          if (discard) watch_q <= WATCH_IDLE;
          if (complete) begin
            watch_q <= WATCH_LIVE;
            watch_stored_q <= 1'b0;
            watch_age_q <= AGE_W'(1);
            watch_ready_q <= m_axis_tready;
          end
        end
        WATCH_LIVE: begin
          if (watch_age_q != '1) watch_age_q <= watch_age_q + AGE_W'(1);
          watch_ready_q <= watch_ready_q && m_axis_tready;
          if (watch_verdict && verdicts.drop) watch_q <= WATCH_DONE;
          if (watch_verdict && !verdicts.drop) watch_stored_q <= 1'b1;
          if (watch_sent) watch_q <= WATCH_DONE;
        end
        default: begin
        end
      endcase
    end
    if (watch_q == WATCH_HELD && complete) watch_record_q <= {s_axis_tdata, first_q};
    if (watch_verdict) begin
      watch_record_q[CROSSTALK_BIT] <= watch_record_q[CROSSTALK_BIT] || verdicts.tag_crosstalk;
      watch_record_q[VETOED_BIT] <= watch_record_q[VETOED_BIT] || verdicts.tag_vetoed;
    end
  end

  // Keep the master port of the clock before
  logic                     past_live_q;
  logic                     past_stalled_q;
  logic [FILTER_BEAT_W-1:0] past_data_q;
  logic                     past_last_q;

  always_ff @(posedge clk) begin
    past_live_q <= rst_n;
    past_stalled_q <= m_axis_tvalid && !m_axis_tready;
    past_data_q <= m_axis_tdata;
    past_last_q <= m_axis_tlast;
  end

  // Property 1: every framed record reaches its verdict once, in order, and every kept record
  // leaves once, in order, as it came in with its flags set
  if (CHECK_PATH) begin : gen_path
    always_comb begin
      if (rst_n) begin
        assert (records.valid == complete_q);
        if (verdicts.valid) begin
          assert (verdicts.record[TAG_W-1:0] == judged_q);
          assert (verdicts.record[FILTER_BEAT_W+:TAG_W] == judged_q);
        end
        if (m_axis_tvalid) begin
          assert (stored_q != '0);
          assert (m_axis_tlast == second_q);
          assert (m_axis_tdata[TAG_W-1:0] == queue_q[head_q]);
        end
        if (m_axis_tvalid && m_axis_tdata[MARK_BIT]) begin
          assert (watch_q == WATCH_LIVE && watch_stored_q);
          assert (m_axis_tdata == (m_axis_tlast ? watch_record_q[FILTER_BEAT_W+:FILTER_BEAT_W]
              : watch_record_q[0+:FILTER_BEAT_W]));
        end
      end
    end
  end

  // Property 2: the credit keeps a FIFO entry for every record accepted and not yet stored
  if (CHECK_CREDIT) begin : gen_credit
    always_comb begin
      if (rst_n) begin
        assert (occupied <= tally_t'(FIFO_DEPTH));
        assert (stored_next <= tally_t'(FIFO_DEPTH));

        // A record completes only with a spare entry, so whole records leave one entry free
        assert (stored_q + pipeline < tally_t'(FIFO_DEPTH));
        if (!first_clock_q) begin
          assert (s_axis_tready == (occupied + tally_t'(1) <= tally_t'(FIFO_DEPTH)));
        end else begin
          assert (!s_axis_tready);
        end
      end
    end
  end

  // Property 3: TVALID, TDATA and TLAST hold while TREADY is low
  if (CHECK_MASTER) begin : gen_master
    always_comb begin
      if (rst_n && past_live_q && past_stalled_q) begin
        assert (m_axis_tvalid);
        assert (m_axis_tdata == past_data_q);
        assert (m_axis_tlast == past_last_q);
      end
    end
  end

  // Property 4: with TREADY high since its arrival, a record has left within BOUND clocks
  if (CHECK_PROGRESS) begin : gen_progress
    always_comb begin
      if (rst_n && watch_q == WATCH_LIVE && watch_ready_q) assert (watch_age_q <= AGE_W'(BOUND));
    end
  end

  // Invariants that make the properties inductive
  if (CHECK_INVARIANTS) begin : gen_invariants
    logic        [INDEX_W:0] slot_end;
    tag_t                    expected_tag;
    int unsigned             marked;

    always_comb begin
      if (rst_n) begin
        // Clock 0 starts empty
        if (first_clock_q) begin
          assert (occupied == '0 && !resync_q && !u_output.valid_q && watch_q == WATCH_IDLE);
        end
        assert (stored_q <= tally_t'(FIFO_DEPTH));
        assert (occupied <= tally_t'(FIFO_DEPTH));

        // Framing and the held first beat
        assert (!(held_q && resync_q));
        assert (u_input.frame_state_q == (held_q ? FRAME_SECOND
            : (resync_q ? FRAME_RESYNC : FRAME_FIRST)));
        if (held_q) begin
          assert (u_input.first_beat_q == first_q);
          assert (first_q[TAG_W-1:0] == arrived_q);
          assert (first_q[MARK_BIT] == (watch_q == WATCH_HELD));
        end
        assert (held_q || watch_q != WATCH_HELD);

        // Records between the input and the verdict, in order
        assert (arrived_q == judged_q + tag_t'(pipeline));
        expected_tag = judged_q;
        for (int stage = JUDGE_STAGES - 1; stage >= 0; stage--) begin
          if (stage_valid_q[stage]) begin
            assert (stage_record_q[stage][TAG_W-1:0] == expected_tag);
            assert (stage_record_q[stage][FILTER_BEAT_W+:TAG_W] == expected_tag);
            expected_tag = expected_tag + tag_t'(1);
          end
        end
        if (records.valid) begin
          assert (records.record[TAG_W-1:0] == expected_tag);
          assert (records.record[FILTER_BEAT_W+:TAG_W] == expected_tag);
        end

        // Output FIFO against the reference queue
        assert (u_output.count_q == COUNT_W'(stored_q));
        assert (32'(u_output.read_index_q) < FIFO_DEPTH);
        assert (32'(u_output.write_index_q) == (32'(u_output.read_index_q) + 32'(stored_q)) % FIFO_DEPTH);
        assert (32'(tail_q) == (32'(head_q) + 32'(stored_q)) % QUEUE_DEPTH);
        assert (u_output.pending_q == COUNT_W'(tally_t'(held_q) + pipeline));
        if (!first_clock_q) begin
          assert (u_output.tready_q == (occupied + tally_t'(1) <= tally_t'(FIFO_DEPTH)));
        end
        for (int position = 0; position < FIFO_DEPTH; position++) begin
          if (tally_t'(position) < stored_q) begin
            assert (u_output.entries_q[(32'(u_output.read_index_q) + position) % FIFO_DEPTH][TAG_W-1:0]
                == queue_q[(32'(head_q) + position) % QUEUE_DEPTH]);
            assert (u_output.entries_q[(32'(u_output.read_index_q) + position) % FIFO_DEPTH][FILTER_BEAT_W+:TAG_W]
                == queue_q[(32'(head_q) + position) % QUEUE_DEPTH]);
          end
        end

        // Master port against the head of the FIFO
        assert (u_output.valid_q || !u_output.last_q);
        assert (u_output.valid_q || !second_q);
        if (u_output.valid_q) begin
          assert (stored_q != '0);
          assert (u_output.last_q == second_q);
          assert (u_output.data_q == (u_output.last_q
              ? u_output.entries_q[u_output.read_index_q][FILTER_BEAT_W+:FILTER_BEAT_W]
              : u_output.entries_q[u_output.read_index_q][0+:FILTER_BEAT_W]));
        end

        // The watched record sits in exactly one place, whole
        marked = 0;
        if (watch_q == WATCH_LIVE && !watch_stored_q) begin
          assert (watch_age_q >= AGE_W'(1) && watch_age_q <= AGE_W'(L_JUDGE));
        end
        if (watch_q == WATCH_LIVE && watch_stored_q) begin
          assert (watch_age_q > AGE_W'(L_JUDGE));
        end
        if (records.valid) begin
          assert (records.record[FILTER_BEAT_W+MARK_BIT] == records.record[MARK_BIT]);
        end
        for (int stage = 0; stage < JUDGE_STAGES; stage++) begin
          if (stage_valid_q[stage]) begin
            assert (stage_record_q[stage][FILTER_BEAT_W+MARK_BIT] == stage_record_q[stage][MARK_BIT]);
          end
        end
        if (records.valid && records.record[MARK_BIT]) begin
          marked++;
          assert (watch_q == WATCH_LIVE && !watch_stored_q && watch_age_q == AGE_W'(1));
          assert (records.record == watch_record_q);
        end
        for (int stage = 0; stage < JUDGE_STAGES; stage++) begin
          if (stage_valid_q[stage] && stage_record_q[stage][MARK_BIT]) begin
            marked++;
            assert (watch_q == WATCH_LIVE && !watch_stored_q && watch_age_q == AGE_W'(stage + 2));
            assert (stage_record_q[stage] == watch_record_q);
          end
        end
        for (int position = 0; position < FIFO_DEPTH; position++) begin
          if (tally_t'(position) < stored_q
              && u_output.entries_q[(32'(u_output.read_index_q) + position) % FIFO_DEPTH][MARK_BIT]) begin
            marked++;
            assert (watch_q == WATCH_LIVE && watch_stored_q);
            assert (u_output.entries_q[(32'(u_output.read_index_q) + position) % FIFO_DEPTH]
                == watch_record_q);
          end
          if (tally_t'(position) < stored_q) begin
            assert (u_output.entries_q[(32'(u_output.read_index_q) + position) % FIFO_DEPTH][FILTER_BEAT_W + MARK_BIT]
                == u_output.entries_q[(32'(u_output.read_index_q) + position) % FIFO_DEPTH][MARK_BIT]);
          end
        end
        assert (marked == ((watch_q == WATCH_LIVE) ? 1 : 0));
        if (watch_q == WATCH_LIVE) begin
          assert (watch_record_q[MARK_BIT] && watch_record_q[FILTER_BEAT_W+MARK_BIT]);
        end
      end
    end
  end

  // Reach a stalled input behind a held first beat, a watched record sent late and one dropped
  if (CHECK_COVER) begin : gen_cover
    always_comb begin
      cover (rst_n && stored_q == tally_t'(FIFO_DEPTH - 1) && held_q && !s_axis_tready);
      cover (rst_n && watch_sent && watch_ready_q && watch_age_q == AGE_W'(BOUND));
      cover (rst_n && watch_verdict && verdicts.drop);
      cover (rst_n && store && sent && stored_q != '0);
    end
  end

endmodule
