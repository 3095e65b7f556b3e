// Coincidence-gate engine checker

module slk_analyzer_gates_checker
  import slk_analyzer_pkg::*;
#(
    parameter int unsigned DEPTH = HISTORY_DEPTH,
    parameter int unsigned TAP_RA_ENTER = 0,
    parameter int unsigned TAP_RA_LEAVE = 1,
    parameter int unsigned TAP_A_ENTER = 2,
    parameter int unsigned TAP_A_LEAVE = 3
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  enable,
    input logic                                  trigger_valid,
    input logic                                  trigger_ready,
    input slk_history_ptr_t                      trigger_index,
    input logic                                  trigger_counted,
    input logic             [     TAP_COUNT-1:0] tap_valid,
    input logic             [     TAP_COUNT-1:0] tap_ready,
    input slk_history_ptr_t [     TAP_COUNT-1:0] tap_index,
    input slk_history_ptr_t [     TAP_COUNT-1:0] position,
    input logic                                  current_valid,
    input slk_history_ptr_t                      current_index,
    input logic                                  current_counted,
    input logic                                  releasing,
    input slk_history_ptr_t                      release_index,
    input logic                                  capture,
    input logic                                  result_valid,
    input logic                                  result_counted,
    input logic             [MULTIPLICITY_W-1:0] result_ra,
    input logic             [MULTIPLICITY_W-1:0] result_a,
    input logic                                  ra_valid,
    input logic                                  ra_ready,
    input logic             [   BIN_INDEX_W-1:0] ra_bin,
    input logic                                  a_valid,
    input logic                                  a_ready,
    input logic             [   BIN_INDEX_W-1:0] a_bin,
    input logic                                  gate_done,
    input slk_gate_result_t                      gate_result
);

  localparam int unsigned TALLY_W = 32;

  typedef logic [TALLY_W-1:0] tally_t;

  // Compare every tap with its trigger
  logic             [TAP_COUNT-1:0] index_wrong;
  logic             [TAP_COUNT-1:0] beyond_trigger;
  logic             [TAP_COUNT-1:0] beyond_reader;
  logic             [TAP_COUNT-1:0] pop_at_trigger;
  logic             [TAP_COUNT-1:0] pop_empty;
  slk_history_ptr_t                 ra_span;
  slk_history_ptr_t                 a_span;

  always_comb begin
    for (int tap = 0; tap < TAP_COUNT; tap++) begin
      index_wrong[tap] = tap_valid[tap] && tap_index[tap] != position[tap];
      beyond_trigger[tap] = current_valid && slk_ptr_before(current_index, position[tap]);
      pop_at_trigger[tap] = tap_ready[tap] && (current_valid ? position[tap] == current_index
          : !releasing || !slk_ptr_before(position[tap], release_index));
      pop_empty[tap] = tap_ready[tap] && !tap_valid[tap];
    end
    ra_span = current_index - position[TAP_RA_LEAVE];
    a_span  = current_index - position[TAP_A_LEAVE];
  end

  // Tally triggers, offers and results
  slk_history_ptr_t next_trigger_q;
  tally_t           counted_taken_q;
  tally_t           ra_taken_q;
  tally_t           a_taken_q;
  tally_t           done_q;
  logic             trigger_pop;
  logic             ra_fire;
  logic             a_fire;

  always_comb begin
    trigger_pop = trigger_valid && trigger_ready;
    ra_fire = ra_valid && ra_ready;
    a_fire = a_valid && a_ready;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      next_trigger_q <= '0;
      counted_taken_q <= '0;
      ra_taken_q <= '0;
      a_taken_q <= '0;
      done_q <= '0;
    end else begin
      if (trigger_pop) begin
        next_trigger_q <= next_trigger_q + HISTORY_PTR_W'(1);
      end
      counted_taken_q <= counted_taken_q + TALLY_W'(trigger_pop && trigger_counted);
      ra_taken_q <= ra_taken_q + TALLY_W'(ra_fire);
      a_taken_q <= a_taken_q + TALLY_W'(a_fire);
      done_q <= done_q + TALLY_W'(gate_done);
    end
  end

  // Compare every tap with the trigger reader
  // A tap may trail the reader by a whole history, which is half the
  // position range, so the distance is compared instead of the serial order.
  always_comb begin
    for (int tap = 0; tap < TAP_COUNT; tap++) begin
      beyond_reader[tap] = next_trigger_q - position[tap] > HISTORY_PTR_W'(DEPTH);
    end
  end

  // The disable condition reads rst_n and enable after the clock edge, which leaves the
  // last clock of a reset and the last disabled clock live. Every attempt therefore also
  // needs rst_n, and enable where it disables, as sampled, and an attempt that looks back
  // needs the clocks it reads out of reset.

  // Triggers in order, each once
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && trigger_ready |-> trigger_valid && enable)
  else $error("gates: trigger popped while empty or disabled");

  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      rst_n && enable && trigger_pop |-> trigger_index == next_trigger_q)
  else $error("gates: trigger %0d taken, %0d expected", trigger_index, next_trigger_q);

  // Taps follow their own reader and never pass the trigger
  assert property (@(posedge clk) disable iff (!rst_n || !enable) rst_n && enable |-> index_wrong == '0)
  else $error("gates: tap index differs from its position (taps %b)", index_wrong);

  assert property (@(posedge clk) disable iff (!rst_n || !enable) rst_n && enable |-> pop_empty == '0)
  else $error("gates: tap popped while empty (taps %b)", pop_empty);

  assert property (@(posedge clk) disable iff (!rst_n || !enable) rst_n && enable |-> pop_at_trigger == '0)
  else $error("gates: tap stepped at or past its trigger (taps %b)", pop_at_trigger);

  assert property (@(posedge clk) disable iff (!rst_n || !enable) rst_n && enable |-> beyond_trigger == '0)
  else $error("gates: tap beyond trigger %0d (taps %b)", current_index, beyond_trigger);

  assert property (@(posedge clk) disable iff (!rst_n || !enable) rst_n && enable |-> beyond_reader == '0)
  else $error("gates: tap beyond the next trigger %0d (taps %b)", next_trigger_q, beyond_reader);

  // Stopped taps in gate order, counts within the entries held
  assert property (@(posedge clk) disable iff (!rst_n || !enable) rst_n && enable && capture |-> !slk_ptr_before(
      position[TAP_RA_ENTER], position[TAP_RA_LEAVE]
  ) && !slk_ptr_before(
      position[TAP_A_ENTER], position[TAP_A_LEAVE]
  ))
  else
    $error(
        "gates: tap order broken at trigger %0d (RA %0d..%0d, A %0d..%0d)",
        current_index,
        position[TAP_RA_LEAVE],
        position[TAP_RA_ENTER],
        position[TAP_A_LEAVE],
        position[TAP_A_ENTER]
    );

  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      rst_n && enable && capture |-> ra_span < HISTORY_PTR_W'(DEPTH) && a_span < HISTORY_PTR_W'(DEPTH))
  else $error("gates: trigger %0d spans %0d and %0d entries", current_index, ra_span, a_span);

  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      rst_n && enable && result_valid |-> result_ra < MULTIPLICITY_W'(DEPTH)
      && result_a < MULTIPLICITY_W'(DEPTH))
  else $error("gates: multiplicities %0d and %0d exceed the history", result_ra, result_a);

  // Bins are the capped multiplicities
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      rst_n && enable && ra_valid |-> ra_bin < BIN_INDEX_W'(MULT_BINS)
      && (result_ra >= MULTIPLICITY_W'(MULT_BINS) ? ra_bin == BIN_INDEX_W'(MULT_BINS - 1)
      : ra_bin == BIN_INDEX_W'(result_ra)))
  else $error("gates: R+A bin %0d for multiplicity %0d", ra_bin, result_ra);

  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      rst_n && enable && a_valid |-> a_bin < BIN_INDEX_W'(MULT_BINS)
      && (result_a >= MULTIPLICITY_W'(MULT_BINS) ? a_bin == BIN_INDEX_W'(MULT_BINS - 1)
      : a_bin == BIN_INDEX_W'(result_a)))
  else $error("gates: A bin %0d for multiplicity %0d", a_bin, result_a);

  // Offers only for counted triggers, held until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (ra_valid || a_valid) |-> enable && result_valid && result_counted)
  else $error("gates: increment offered without a counted result");

  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      rst_n && enable && ra_valid && !ra_ready |=> ra_valid && $stable(
      ra_bin
  ))
  else $error("gates: R+A offer dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      rst_n && enable && a_valid && !a_ready |=> a_valid && $stable(
      a_bin
  ))
  else $error("gates: A offer dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      rst_n && enable && result_valid && result_counted && !(ra_fire || a_fire) |=> $stable(
      result_ra
  ) && $stable(
      result_a
  ))
  else $error("gates: result changed before it was taken");

  // Each counted trigger handed over once
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      rst_n && enable |-> ra_taken_q - done_q <= TALLY_W'(1'b1) && a_taken_q - done_q <= TALLY_W'(1'b1))
  else $error("gates: %0d R+A and %0d A increments for %0d results", ra_taken_q, a_taken_q, done_q);

  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      rst_n && enable && gate_done |-> ra_taken_q == done_q + TALLY_W'(1'b1) && a_taken_q == done_q + TALLY_W'(1'b1)
      && gate_result.ra == $past(
      result_ra
  ) && gate_result.a == $past(
      result_a
  ))
  else $error("gates: result reported without both increments or with other counts");

  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      rst_n && enable |-> counted_taken_q - done_q == TALLY_W'(current_valid && current_counted)
      + TALLY_W'(result_valid && result_counted) + TALLY_W'(gate_done))
  else $error("gates: %0d counted triggers taken, %0d finished", counted_taken_q, done_q);

endmodule

bind slk_analyzer_gates slk_analyzer_gates_checker #(
    .DEPTH       (DEPTH),
    .TAP_RA_ENTER(TAP_RA_ENTER),
    .TAP_RA_LEAVE(TAP_RA_LEAVE),
    .TAP_A_ENTER (TAP_A_ENTER),
    .TAP_A_LEAVE (TAP_A_LEAVE)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .enable         (control.enable),
    .trigger_valid  (trigger.valid),
    .trigger_ready  (trigger.ready),
    .trigger_index  (trigger.index),
    .trigger_counted(trigger.entry.counted),
    .tap_valid      (tap_valid),
    .tap_ready      (tap_ready),
    .tap_index      ({a_leave.index, a_enter.index, ra_leave.index, ra_enter.index}),
    .position       (position_q),
    .current_valid  (current_valid_q),
    .current_index  (current_index_q),
    .current_counted(current_counted_q),
    .releasing      (releasing),
    .release_index  (release_index_q),
    .capture        (capture),
    .result_valid   (result_valid_q),
    .result_counted (result_counted_q),
    .result_ra      (result_ra_q),
    .result_a       (result_a_q),
    .ra_valid       (ra.valid),
    .ra_ready       (ra.ready),
    .ra_bin         (ra.bin),
    .a_valid        (a.valid),
    .a_ready        (a.ready),
    .a_bin          (a.bin),
    .gate_done      (control.gate_done),
    .gate_result    (control.gate_result)
);
