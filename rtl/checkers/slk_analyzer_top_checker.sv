// Analyzer top-level checker

module slk_analyzer_top_checker (
    input logic clk,
    input logic rst_n,
    input logic s_axis_tready,
    input logic irq,
    input logic trigger,
    input logic gate_done,
    input logic rossi_pair,
    input logic rossi_done,
    input logic ra_taken,
    input logic a_taken,
    input logic rossi_taken,
    input logic running,
    input logic done
);

  localparam int unsigned TALLY_W = 32;

  logic [TALLY_W-1:0] triggers_q;
  logic [TALLY_W-1:0] gate_done_q;
  logic [TALLY_W-1:0] rossi_done_q;
  logic [TALLY_W-1:0] ra_taken_q;
  logic [TALLY_W-1:0] a_taken_q;
  logic [TALLY_W-1:0] rossi_pairs_q;
  logic [TALLY_W-1:0] rossi_taken_q;
  logic               past_valid_q;

  // Tally the counted triggers through both engines since reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      triggers_q <= '0;
      gate_done_q <= '0;
      rossi_done_q <= '0;
      ra_taken_q <= '0;
      a_taken_q <= '0;
      rossi_pairs_q <= '0;
      rossi_taken_q <= '0;
      past_valid_q <= 1'b0;
    end else begin
      triggers_q <= triggers_q + TALLY_W'(trigger);
      gate_done_q <= gate_done_q + TALLY_W'(gate_done);
      rossi_done_q <= rossi_done_q + TALLY_W'(rossi_done);
      ra_taken_q <= ra_taken_q + TALLY_W'(ra_taken);
      a_taken_q <= a_taken_q + TALLY_W'(a_taken);
      rossi_pairs_q <= rossi_pairs_q + TALLY_W'(rossi_pair);
      rossi_taken_q <= rossi_taken_q + TALLY_W'(rossi_taken);
      past_valid_q <= 1'b1;
    end
  end

  // Ports in reset
  assert property (@(posedge clk) s_axis_tready == rst_n)
  else $error("top: s_axis_tready is not rst_n");

  assert property (@(posedge clk) !rst_n |-> !irq)
  else $error("top: irq high in reset");

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled, and an attempt that
  // looks back needs the clocks it reads out of reset.

  // Every result belongs to a counted trigger
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> gate_done_q <= triggers_q)
  else $error("top: %0d gate results for %0d counted triggers", gate_done_q, triggers_q);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> rossi_done_q <= triggers_q)
  else $error("top: %0d Rossi results for %0d counted triggers", rossi_done_q, triggers_q);

  // Each gate result is one increment of each histogram, each Rossi pair one increment
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> ra_taken_q - gate_done_q <= 1)
  else $error("top: %0d R+A increments for %0d gate results", ra_taken_q, gate_done_q);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> a_taken_q - gate_done_q <= 1)
  else $error("top: %0d A increments for %0d gate results", a_taken_q, gate_done_q);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> rossi_taken_q - rossi_pairs_q <= 1)
  else $error("top: %0d Rossi increments for %0d pairs", rossi_taken_q, rossi_pairs_q);

  // A finished cycle has every counted trigger through both engines
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && past_valid_q && $rose(
      done
  ) |-> triggers_q == gate_done_q && triggers_q == rossi_done_q && ra_taken_q == gate_done_q &&
      a_taken_q == gate_done_q && rossi_taken_q == rossi_pairs_q)
  else
    $error(
        "top: DONE with %0d counted triggers, %0d gate and %0d Rossi results",
        triggers_q,
        gate_done_q,
        rossi_done_q
    );

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !(running && done))
  else $error("top: DONE while running");

endmodule

bind slk_analyzer_top slk_analyzer_top_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tready(s_axis_tready),
    .irq(irq),
    .trigger(control.input_strobe.trigger),
    .gate_done(control.gate_done),
    .rossi_pair(control.rossi_pair),
    .rossi_done(control.rossi_done),
    .ra_taken(increment_ra.valid && increment_ra.ready),
    .a_taken(increment_a.valid && increment_a.ready),
    .rossi_taken(increment_rossi.valid && increment_rossi.ready),
    .running(control.running),
    .done(u_registers.sticky_q[0])
);
