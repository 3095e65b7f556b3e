// Rossi-alpha engine checker

module slk_analyzer_rossi_checker
  import slk_analyzer_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                enable,
    input logic                                trigger_valid,
    input logic                                trigger_ready,
    input slk_history_ptr_t                    trigger_index,
    input logic                                trigger_counted,
    input logic                                stage_valid,
    input logic                                stage_break,
    input logic                                stage_counted,
    input logic                                advance,
    input logic             [ROSSI_WINDOW-1:0] hit_next,
    input logic             [ROSSI_WINDOW-1:0] window_valid,
    input logic                                hits_valid,
    input logic                                hits_counted,
    input logic             [ROSSI_WINDOW-1:0] hits,
    input logic                                rossi_valid,
    input logic                                rossi_ready,
    input logic             [ BIN_INDEX_W-1:0] rossi_bin,
    input logic                                rossi_pair,
    input logic                                rossi_truncated,
    input logic                                rossi_done
);

  localparam int unsigned TALLY_W = 32;
  localparam int unsigned PAIRS_W = $clog2(ROSSI_WINDOW + 2);

  typedef logic [TALLY_W-1:0] tally_t;

  logic trigger_pop;
  logic fire;

  always_comb begin
    trigger_pop = trigger_valid && trigger_ready;
    fire = rossi_valid && rossi_ready;
  end

  // Tally triggers and pairs
  slk_history_ptr_t               next_trigger_q;
  tally_t                         counted_taken_q;
  tally_t                         done_q;
  logic             [PAIRS_W-1:0] pairs_q;
  logic             [PAIRS_W-1:0] hits_total_q;
  logic             [PAIRS_W-1:0] hits_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      next_trigger_q <= '0;
      counted_taken_q <= '0;
      done_q <= '0;
      pairs_q <= '0;
    end else begin
      if (trigger_pop) begin
        next_trigger_q <= next_trigger_q + HISTORY_PTR_W'(1);
      end
      counted_taken_q <= counted_taken_q + TALLY_W'(trigger_pop && trigger_counted);
      done_q <= done_q + TALLY_W'(rossi_done);
      if (rossi_done) begin
        pairs_q <= '0;
      end else begin
        pairs_q <= pairs_q + PAIRS_W'(rossi_pair);
      end
    end
  end

  // Count the hits of each trigger as it enters the sender
  always_ff @(posedge clk) begin
    if (advance) begin
      hits_total_q <= PAIRS_W'($countones(hit_next));
    end
    hits_last_q <= hits_total_q;
  end

  // The disable condition reads rst_n and enable after the clock edge, which leaves the
  // last clock of a reset and the last disabled clock live. Every attempt therefore also
  // needs rst_n, and enable where it disables, as sampled, and an attempt that looks back
  // needs the clocks it reads out of reset.

  // Triggers in order, each once
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && trigger_ready |-> trigger_valid && enable)
  else $error("rossi: trigger popped while empty or disabled");

  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      rst_n && enable && trigger_pop |-> trigger_index == next_trigger_q)
  else $error("rossi: trigger %0d taken, %0d expected", trigger_index, next_trigger_q);

  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      rst_n && enable |-> counted_taken_q - done_q == TALLY_W'(stage_valid && stage_counted)
      + TALLY_W'(hits_valid && hits_counted) + TALLY_W'(rossi_done))
  else $error("rossi: %0d counted triggers taken, %0d finished", counted_taken_q, done_q);

  // Window holds the newest events, at most 32
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> (window_valid & (window_valid + ROSSI_WINDOW'(1'b1))) == '0)
  else $error("rossi: window slots %b not filled from the newest", window_valid);

  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      rst_n && enable && advance |-> (hit_next & ~window_valid) == '0)
  else $error("rossi: hit in an empty window slot (%b, window %b)", hit_next, window_valid);

  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      rst_n && enable && advance && hit_next[ROSSI_WINDOW-1] |-> &window_valid)
  else $error("rossi: window truncated while not full");

  // No hit across a break
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      rst_n && enable && advance && stage_break |-> hit_next == '0 ##1 window_valid == ROSSI_WINDOW'(1'b1))
  else $error("rossi: break trigger has hits or keeps older events");

  // Hits offered one per clock and held until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && rossi_valid |-> enable && hits_valid && hits_counted && hits != '0)
  else $error("rossi: hit offered without a counted trigger");

  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      rst_n && enable && hits_valid && hits_counted && hits != '0 |-> rossi_valid)
  else $error("rossi: pending hit not offered");

  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      rst_n && enable && rossi_valid && !rossi_ready |=> rossi_valid && $stable(
      rossi_bin
  ))
  else $error("rossi: hit dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      rst_n && enable && rossi_valid |-> {1'b0, rossi_bin} < (BIN_INDEX_W + 1)'(ROSSI_BINS))
  else $error("rossi: bin %0d out of range", rossi_bin);

  // One pair per hit taken, at most the window per trigger
  assert property (@(posedge clk) disable iff (!rst_n || !enable) rst_n && enable |-> rossi_pair == ($past(
      rst_n
  ) && $past(
      enable
  ) && $past(
      fire
  )))
  else $error("rossi: pair strobe does not follow the hits taken");

  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      rst_n && enable |-> pairs_q + PAIRS_W'(rossi_pair) <= PAIRS_W'(ROSSI_WINDOW))
  else $error("rossi: more than %0d pairs for one trigger", ROSSI_WINDOW);

  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      rst_n && enable && rossi_done |-> pairs_q + PAIRS_W'(rossi_pair) == hits_last_q)
  else
    $error(
        "rossi: %0d pairs for a trigger of %0d hits", pairs_q + PAIRS_W'(rossi_pair), hits_last_q
    );

  assert property (@(posedge clk) disable iff (!rst_n || !enable) rst_n && enable && rossi_truncated |-> rossi_done)
  else $error("rossi: truncation reported apart from its trigger");

endmodule

bind slk_analyzer_rossi slk_analyzer_rossi_checker u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .enable         (control.enable),
    .trigger_valid  (trigger.valid),
    .trigger_ready  (trigger.ready),
    .trigger_index  (trigger.index),
    .trigger_counted(trigger.entry.counted),
    .stage_valid    (trigger_valid_q),
    .stage_break    (trigger_break_q),
    .stage_counted  (trigger_counted_q),
    .advance        (advance),
    .hit_next       (hit_d),
    .window_valid   (window_valid_q),
    .hits_valid     (hits_valid_q),
    .hits_counted   (hits_counted_q),
    .hits           (hit_q),
    .rossi_valid    (rossi.valid),
    .rossi_ready    (rossi.ready),
    .rossi_bin      (rossi.bin),
    .rossi_pair     (control.rossi_pair),
    .rossi_truncated(control.rossi_truncated),
    .rossi_done     (control.rossi_done)
);
