// Filter output checker

module slk_filter_output_checker
  import slk_filter_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = FILTER_FIFO_DEPTH
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              verdict_valid,
    input logic [       FILTER_RECORD_W-1:0] verdict_record,
    input logic                              verdict_drop,
    input logic                              tag_crosstalk,
    input logic                              tag_vetoed,
    input logic                              hold,
    input logic                              release_held,
    input logic                              tready,
    input logic                              record_out,
    input logic                              output_empty,
    input logic [$clog2(FIFO_DEPTH + 1)-1:0] fifo_count,
    input logic [$clog2(FIFO_DEPTH + 1)-1:0] pending,
    input logic                              m_axis_tvalid,
    input logic                              m_axis_tready,
    input logic [         FILTER_BEAT_W-1:0] m_axis_tdata,
    input logic                              m_axis_tlast
);

  // Record bits of the CROSSTALK and VETOED flags
  localparam int unsigned CROSSTALK_RECORD_BIT = 99;
  localparam int unsigned VETOED_RECORD_BIT = 100;

  // Reference counts in a wide type, so that no wrap can hide an overflow
  localparam int unsigned TALLY_W = 8;
  localparam int unsigned QUEUE_DEPTH = FIFO_DEPTH + 1;
  localparam int unsigned QUEUE_INDEX_W = $clog2(QUEUE_DEPTH);

  // Clocks within which a record leaves while TREADY stays high from its arrival
  localparam int unsigned BACKLOG_CLOCKS = 2 * (FIFO_DEPTH - 2);
  localparam int unsigned LEAVE_BOUND = (L_FILTER > BACKLOG_CLOCKS ? L_FILTER : BACKLOG_CLOCKS) + 1;
  localparam int unsigned AGE_W = $clog2(LEAVE_BOUND + 2);

  typedef logic [TALLY_W-1:0] tally_t;
  typedef logic [QUEUE_INDEX_W-1:0] queue_index_t;

  // Step an index round the reference queue
  function automatic queue_index_t next_slot(input queue_index_t index);
    return index == queue_index_t'(QUEUE_DEPTH - 1) ? '0 : index + queue_index_t'(1);
  endfunction

  // Credit reference
  logic                               store;
  logic                               transfer;
  logic                               sent;
  tally_t                             stored_q;
  tally_t                             pending_q;
  tally_t                             stored_next;
  tally_t                             pending_next;
  logic                               tready_q;
  logic                               record_out_q;

  // Reference queue of the kept records, flags set
  logic         [FILTER_RECORD_W-1:0] queue_q         [QUEUE_DEPTH];
  queue_index_t                       head_q;
  queue_index_t                       tail_q;
  logic         [FILTER_RECORD_W-1:0] expected_record;
  logic         [FILTER_RECORD_W-1:0] head_record;
  logic         [  FILTER_BEAT_W-1:0] head_beat;
  logic                               second_beat_q;

  // Age of each stored record since its arrival, and TREADY high in every clock since
  logic         [      L_JUDGE-1:0] ready_history_q;
  logic         [        AGE_W-1:0] age_q           [QUEUE_DEPTH];
  logic                             ready_since_q   [QUEUE_DEPTH];
  logic         [  QUEUE_DEPTH-1:0] live;

  // Clock 0
  logic                               in_reset_q;
  logic                               first;

  always_comb begin
    store = verdict_valid && !verdict_drop;
    transfer = m_axis_tvalid && m_axis_tready;
    sent = transfer && m_axis_tlast;
    stored_next = stored_q + tally_t'(store) - tally_t'(sent);
    pending_next = pending_q + tally_t'(hold) - tally_t'(release_held) - tally_t'(verdict_valid);
    expected_record = verdict_record;
    expected_record[CROSSTALK_RECORD_BIT] = verdict_record[CROSSTALK_RECORD_BIT] || tag_crosstalk;
    expected_record[VETOED_RECORD_BIT] = verdict_record[VETOED_RECORD_BIT] || tag_vetoed;
    head_record = queue_q[head_q];
    head_beat = second_beat_q ? head_record[FILTER_BEAT_W+:FILTER_BEAT_W]
        : head_record[0+:FILTER_BEAT_W];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stored_q <= '0;
      pending_q <= '0;
      tready_q <= 1'b0;
      record_out_q <= 1'b0;
      head_q <= '0;
      tail_q <= '0;
      second_beat_q <= 1'b0;
    end else begin
      stored_q <= stored_next;
      pending_q <= pending_next;
      tready_q <= stored_next + pending_next + tally_t'(1) <= tally_t'(FIFO_DEPTH);
      record_out_q <= sent;
      if (store) begin
        tail_q <= next_slot(tail_q);
      end
      if (sent) begin
        head_q <= next_slot(head_q);
      end
      if (transfer) begin
        second_beat_q <= !second_beat_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store) begin
      queue_q[tail_q] <= expected_record;
    end
  end

  // Follow the age of every stored record
  // A record is stored L_JUDGE clocks after its arrival, so the ready history covers the
  // clocks from its arrival to its store.
  always_comb begin
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      live[slot] = tally_t'((slot + QUEUE_DEPTH - int'(head_q)) % QUEUE_DEPTH) < stored_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_history_q <= '0;
    end else begin
      ready_history_q <= {ready_history_q[L_JUDGE-2:0], m_axis_tready};
    end
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      if (store && tail_q == queue_index_t'(slot)) begin
        age_q[slot] <= AGE_W'(L_JUDGE + 1);
        ready_since_q[slot] <= &ready_history_q && m_axis_tready;
      end else begin
        if (age_q[slot] != '1) age_q[slot] <= age_q[slot] + 1'b1;
        ready_since_q[slot] <= ready_since_q[slot] && m_axis_tready;
      end
    end
  end

  always_ff @(posedge clk) begin
    in_reset_q <= !rst_n;
  end

  assign first = rst_n && in_reset_q;

  // Ready and TVALID in reset and in clock 0
  assert property (@(posedge clk) !rst_n |-> !tready)
  else $error("output: credit ready high in reset");

  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid)
  else $error("output: m_axis_tvalid high in reset");

  assert property (@(posedge clk) first |-> !tready)
  else $error("output: credit ready high in clock 0");

  assert property (@(posedge clk) first |-> !m_axis_tvalid)
  else $error("output: m_axis_tvalid high in clock 0");

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled.

  // Credit
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> tready == tready_q)
  else $error("output: credit ready differs from the credit rule");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> tally_t'(fifo_count) == stored_q)
  else $error("output: FIFO count differs from the reference");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> tally_t'(pending) == pending_q)
  else $error("output: pending count differs from the reference");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> stored_q + pending_q <= tally_t'(FIFO_DEPTH))
  else $error("output: stored and pending records exceed the FIFO");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && hold |-> stored_q + pending_q < tally_t'(FIFO_DEPTH))
  else $error("output: first beat taken with no FIFO entry left for its record");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> stored_q < tally_t'(FIFO_DEPTH))
  else $error("output: every FIFO entry holds a record, with none left for a held first beat");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && store |-> stored_q < tally_t'(FIFO_DEPTH) || sent)
  else $error("output: record stored into a full FIFO");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (verdict_valid || release_held) |-> pending_q != '0)
  else $error("output: verdict or released beat with no record pending");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && hold |-> !release_held)
  else $error("output: hold and release_held in one clock");

  // AXI4-Stream master
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ))
  else $error("output: TVALID, TDATA or TLAST changed while TREADY was low");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_axis_tvalid |-> m_axis_tlast == second_beat_q)
  else $error("output: TLAST on the wrong beat of a record");

  // Records in order, flags set
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && m_axis_tvalid |-> stored_q != '0)
  else $error("output: beat sent with no record stored");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_axis_tvalid |-> m_axis_tdata == head_beat)
  else $error("output: beat does not match the oldest stored record");

  // Latency and spacing
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && store && output_empty |=> !m_axis_tvalid ##1 m_axis_tvalid && !m_axis_tlast)
  else $error("output: first beat of a record into an empty FIFO not two clocks after its store");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !m_axis_tvalid && stored_q != '0 |=> m_axis_tvalid && !m_axis_tlast)
  else $error("output: stored record not sent in the next clock");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && transfer && !m_axis_tlast |=> m_axis_tvalid && m_axis_tlast)
  else $error("output: second beat not in the clock after the first beat's transfer");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && sent && stored_q > tally_t'(1) |=> m_axis_tvalid && !m_axis_tlast)
  else $error("output: next record not sent in the clock after the previous one left");

  // Leave within the bound while TREADY stays high
  for (genvar slot = 0; slot < QUEUE_DEPTH; slot++) begin : g_leave
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && live[slot] && ready_since_q[slot] |-> age_q[slot] <= AGE_W'(LEAVE_BOUND))
    else $error("output: record not gone %0d clocks after its arrival with TREADY high", LEAVE_BOUND);
  end

  // Status and strobes
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> record_out == record_out_q)
  else $error("output: record_out strobe is not the clock after a record left");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> output_empty == (stored_q == '0 && !m_axis_tvalid))
  else $error("output: output_empty disagrees with the records stored");

  // Known control outputs
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !$isunknown(
      {tready, record_out, output_empty, m_axis_tvalid, m_axis_tlast, fifo_count, pending}
  ))
  else $error("output: a control output is unknown");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && m_axis_tvalid |-> !$isunknown(
      m_axis_tdata
  ))
  else $error("output: TDATA unknown while TVALID is high");

  // Cases reached
  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && stored_q + pending_q == tally_t'(FIFO_DEPTH));

  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && stored_q == tally_t'(FIFO_DEPTH - 1) && pending_q == tally_t'(1));

  cover property (@(posedge clk) disable iff (!rst_n) rst_n && tready ##1 !tready);

  cover property (@(posedge clk) disable iff (!rst_n) rst_n && store && sent);

  cover property (@(posedge clk) disable iff (!rst_n) rst_n && verdict_valid && verdict_drop);

  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && store && tag_crosstalk && tag_vetoed);

  cover property (@(posedge clk) disable iff (!rst_n) rst_n && m_axis_tvalid && !m_axis_tready);

  cover property (@(posedge clk) disable iff (!rst_n) rst_n && sent ##1 transfer && !m_axis_tlast);

endmodule

bind slk_filter_output slk_filter_output_checker #(
    .FIFO_DEPTH(FIFO_DEPTH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .verdict_valid(verdicts.valid),
    .verdict_record(verdicts.record),
    .verdict_drop(verdicts.drop),
    .tag_crosstalk(verdicts.tag_crosstalk),
    .tag_vetoed(verdicts.tag_vetoed),
    .hold(credit.hold),
    .release_held(credit.release_held),
    .tready(credit.tready),
    .record_out(count.record_out),
    .output_empty(status.output_empty),
    .fifo_count(count_q),
    .pending(pending_q),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tlast(m_axis_tlast)
);
