// Event history checker

module slk_analyzer_history_checker
  import slk_analyzer_pkg::*;
#(
    parameter int unsigned DEPTH = HISTORY_DEPTH,
    parameter int unsigned BUFFERED_W = $clog2(PREFETCH_DEPTH + 1),
    parameter int unsigned SLOT_W = $clog2(PREFETCH_DEPTH)
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  enable,
    input logic                                                  event_valid,
    input slk_history_entry_t                                    event_entry,
    input logic                                                  full,
    input logic                                                  write,
    input slk_history_ptr_t                                      write_ptr,
    input logic               [READER_COUNT-1:0]                 grant,
    input logic               [READER_COUNT-1:0]                 read_valid,
    input logic               [READER_COUNT-1:0]                 read_ready,
    input slk_history_entry_t [READER_COUNT-1:0]                 read_entry,
    input slk_history_ptr_t   [READER_COUNT-1:0]                 read_index,
    input slk_history_ptr_t   [READER_COUNT-1:0]                 pop_ptr,
    input slk_history_ptr_t   [READER_COUNT-1:0]                 fetch_ptr,
    input slk_history_ptr_t   [READER_COUNT-1:0]                 backlog,
    input logic               [READER_COUNT-1:0][BUFFERED_W-1:0] buffered,
    input logic               [READER_COUNT-1:0][    SLOT_W-1:0] head,
    input logic               [READER_COUNT-1:0][    SLOT_W-1:0] tail,
    input logic               [READER_COUNT-1:0]                 returning
);

  localparam int unsigned TALLY_W = 32;
  localparam int unsigned ADDRESS_W = $clog2(DEPTH);

  typedef logic [TALLY_W-1:0] tally_t;

  // Observed history
  slk_history_entry_t                    shadow       [2*DEPTH];
  tally_t                                writes_q;
  tally_t             [READER_COUNT-1:0] pops_q;
  logic                                  enabled_q;
  logic               [READER_COUNT-1:0] held_q;
  slk_history_entry_t [READER_COUNT-1:0] held_entry_q;
  slk_history_ptr_t   [READER_COUNT-1:0] held_index_q;

  // Keep two histories of entries, so that an overwritten entry is seen
  always_ff @(posedge clk) begin
    if (write) begin
      shadow[write_ptr[ADDRESS_W:0]] <= event_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      writes_q <= '0;
      pops_q   <= '0;
      held_q   <= '0;
    end else begin
      writes_q <= writes_q + TALLY_W'(write);
      for (int reader = 0; reader < READER_COUNT; reader++) begin
        pops_q[reader] <= pops_q[reader] + TALLY_W'(read_valid[reader] && read_ready[reader]);
      end
      held_q <= read_valid & ~read_ready;
    end
    enabled_q <= rst_n && enable;
    held_entry_q <= read_entry;
    held_index_q <= read_index;
  end

  // Judge every reader
  logic [READER_COUNT-1:0] passed_write;
  logic [READER_COUNT-1:0] overwrite_risk;
  logic [READER_COUNT-1:0] overwrite;
  logic [READER_COUNT-1:0] backlog_wrong;
  logic [READER_COUNT-1:0] overflow;
  logic [READER_COUNT-1:0] grant_wrong;
  logic [READER_COUNT-1:0] slots_wrong;
  logic [READER_COUNT-1:0] waiting;
  logic [READER_COUNT-1:0] unwritten;
  logic [READER_COUNT-1:0] out_of_order;
  logic [READER_COUNT-1:0] entry_wrong;
  logic [READER_COUNT-1:0] unstable;
  logic [READER_COUNT-1:0] position_left;
  logic                    any_full;

  always_comb begin
    any_full = 1'b0;
    for (int reader = 0; reader < READER_COUNT; reader++) begin
      slk_history_ptr_t written;
      slk_history_ptr_t reserved;
      slk_history_ptr_t unfetched;
      logic [BUFFERED_W:0] held;
      logic pop;

      written = write_ptr - pop_ptr[reader];
      reserved = fetch_ptr[reader] - pop_ptr[reader];
      unfetched = write_ptr - fetch_ptr[reader];
      held = {1'b0, buffered[reader]} + (BUFFERED_W + 1)'(returning[reader]);
      pop = read_valid[reader] && read_ready[reader];
      any_full = any_full || written >= HISTORY_PTR_W'(DEPTH);

      passed_write[reader] = reserved > written || unfetched > written;
      overwrite_risk[reader] = written > HISTORY_PTR_W'(DEPTH);
      overwrite[reader] = write && written >= HISTORY_PTR_W'(DEPTH);
      backlog_wrong[reader] = backlog[reader] != written;
      overflow[reader] = held > (BUFFERED_W + 1)'(PREFETCH_DEPTH)
          || reserved != HISTORY_PTR_W'(buffered[reader]) + HISTORY_PTR_W'(returning[reader]);
      waiting[reader] = unfetched != '0 && held < (BUFFERED_W + 1)'(PREFETCH_DEPTH);
      grant_wrong[reader] = grant[reader] && (write || !waiting[reader]);
      slots_wrong[reader] = tail[reader] != head[reader] + SLOT_W'(buffered[reader]);
      unwritten[reader] = pop && pops_q[reader] >= writes_q;
      out_of_order[reader] = pop && read_index[reader] != pops_q[reader][HISTORY_PTR_W-1:0];
      entry_wrong[reader] = pop && read_entry[reader] != shadow[read_index[reader][ADDRESS_W:0]];
      unstable[reader] = held_q[reader] && enable && (!read_valid[reader]
          || read_entry[reader] != held_entry_q[reader]
          || read_index[reader] != held_index_q[reader]);
      position_left[reader] = pop_ptr[reader] != '0 || fetch_ptr[reader] != '0
          || buffered[reader] != '0 || returning[reader];
    end
  end

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled, and an attempt that
  // looks back needs the clocks it reads out of reset.

  // Known control after reset
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !$isunknown(
      {full, read_valid, grant, write}
  ))
  else $error("history: unknown full, valid, grant or write");

  // Write side
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !(event_valid && full))
  else $error("history: write while full");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> full == (enable && any_full))
  else
    $error(
        "history: full is %0d, the positions give %0d", $sampled(full), $sampled(enable && any_full)
    );

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> $onehot0({write, grant}))
  else
    $error(
        "history: more than one RAM access, write %0d grant %b", $sampled(write), $sampled(grant)
    );

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> writes_q[HISTORY_PTR_W-1:0] == write_ptr)
  else
    $error("history: write position %0d after %0d writes", $sampled(write_ptr), $sampled(writes_q));

  // Reader positions
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> passed_write == '0)
  else $error("history: readers %b passed the write position", $sampled(passed_write));

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> overwrite_risk == '0)
  else $error("history: readers %b more than a history behind", $sampled(overwrite_risk));

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> overwrite == '0)
  else $error("history: write over the oldest entry readers %b still need", $sampled(overwrite));

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> backlog_wrong == '0)
  else
    $error("history: backlog of readers %b disagrees with the positions", $sampled(backlog_wrong));

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> overflow == '0)
  else $error("history: prefetch of readers %b overflows or lost count", $sampled(overflow));

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> grant_wrong == '0)
  else $error("history: readers %b granted without space or entry", $sampled(grant_wrong));

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> slots_wrong == '0)
  else $error("history: slot tail of readers %b is not the head plus the count", $sampled(slots_wrong));

  // The RAM never idles while a reader has space and an unread entry
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && enable && !write |-> grant != '0 || waiting == '0)
  else $error("history: RAM idle while readers %b wait for an entry", $sampled(waiting));

  // Delivery in order, once each
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> unwritten == '0)
  else $error("history: readers %b popped more entries than were written", $sampled(unwritten));

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> out_of_order == '0)
  else $error("history: readers %b popped out of order", $sampled(out_of_order));

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> entry_wrong == '0)
  else
    $error(
        "history: readers %b popped an entry that differs from the one written",
        $sampled(
            entry_wrong
        )
    );

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> unstable == '0)
  else $error("history: readers %b changed a held entry before it was taken", $sampled(unstable));

  // Disabled state
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !enable |-> read_valid == '0 && !full)
  else $error("history: valid or full while disabled");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !enabled_q |-> write_ptr == '0 && position_left == '0)
  else $error("history: positions not cleared after a disabled clock");

endmodule

bind slk_analyzer_history slk_analyzer_history_checker #(
    .DEPTH(DEPTH),
    .BUFFERED_W(BUFFERED_W),
    .SLOT_W(SLOT_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .enable(enable),
    .event_valid(events.valid),
    .event_entry(events.entry),
    .full(events.full),
    .write(write),
    .write_ptr(write_ptr_q),
    .grant(grant),
    .read_valid(read_valid),
    .read_ready(read_ready),
    .read_entry(read_entry),
    .read_index(read_index),
    .pop_ptr(pop_ptr_q),
    .fetch_ptr(fetch_ptr_q),
    .backlog(backlog_q),
    .buffered(buffered_q),
    .head(head_q),
    .tail(tail_q),
    .returning(return_q)
);
