// Pile-up detector checker

module slk_pileup_checker
  import slk_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            sample_valid,
    input slk_tick_t       sample_tick,
    input logic            three_valid,
    input logic            three_warmup,
    input slk_tick_t       three_tick,
    input logic      [1:0] state,
    input logic            mark_valid,
    input slk_tick_t       mark_onset
);

  localparam logic [1:0] IDLE = 2'd0;
  localparam logic [1:0] FALLING = 2'd2;
  localparam logic [1:0] TAIL = 2'd3;

  // Tick of the sample behind the mark register
  slk_tick_t three_tick_q;
  slk_tick_t span;

  always_ff @(posedge clk) begin
    three_tick_q <= three_tick;
  end

  assign span = three_tick_q - mark_onset;

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled, and an attempt that
  // looks back needs the clocks it reads out of reset.

  // Input beats in tick order
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) && sample_valid && $past(
      sample_valid
  ) |-> sample_tick == $past(
      sample_tick
  ) + TICK_W'(1))
  else $error("pileup: sample tick %0d follows %0d", sample_tick, $past(sample_tick));

  // A mark never lies after the sample that completes it, and never far before it
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && mark_valid |-> $past(
      rst_n
  ) && $past(
      three_valid
  ) && span <= TICK_W'(MARK_SPAN_MAX))
  else
    $error("pileup: mark onset %0d is %0d samples before tick %0d", mark_onset, span, three_tick_q);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && mark_valid |-> $past(
      rst_n
  ) && !$past(
      three_warmup
  ))
  else $error("pileup: mark during warm-up");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && mark_valid |=> !mark_valid)
  else $error("pileup: marks on consecutive samples");

  // Warm-up holds the detector in IDLE, and the tail lobe follows a fall
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) && $past(
      three_valid && three_warmup
  ) |-> state == IDLE)
  else $error("pileup: detector left IDLE during warm-up");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) && state == TAIL && $past(
      state
  ) != TAIL |-> $past(
      state
  ) == FALLING)
  else $error("pileup: tail lobe entered from state %0d", $past(state));

endmodule

bind slk_pileup slk_pileup_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .sample_valid(samples.valid),
    .sample_tick(samples.tick),
    .three_valid(three_valid_q),
    .three_warmup(three_warmup_q),
    .three_tick(three_tick_q),
    .state(state_q),
    .mark_valid(marks.valid),
    .mark_onset(marks.onset)
);
