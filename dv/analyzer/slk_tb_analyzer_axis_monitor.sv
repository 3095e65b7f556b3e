// AXI4-Stream assertions at the analyzer's input

module slk_tb_analyzer_axis_monitor (
    input logic         clk,
    input logic         rst_n,
    input logic         tvalid,
    input logic         tready,
    input logic [127:0] tdata,
    input logic         tlast
);

  // Ready follows reset
  ready_out_of_reset :
  assert property (@(posedge clk) rst_n |-> tready)
  else $error("axis: tready low out of reset");

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tready)
  else $error("axis: tready high while rst_n is low");

  no_transfer_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(tvalid && tready))
  else $error("axis: beat transferred while rst_n is low");

  known_ready :
  assert property (@(posedge clk) !$isunknown(tready))
  else $error("axis: tready unknown");

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled, and an attempt that
  // looks back needs the clocks it reads out of reset.

  // Source side, for the bus-functional model
  held_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tlast
  ))
  else $error("axis: beat changed or withdrawn before the handshake");

  known_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && tvalid |-> !$isunknown(
      tdata
  ) && !$isunknown(
      tlast
  ))
  else $error("axis: beat unknown");

  // Cover points
  cover_beat_at_clock_zero :
  cover property (@(posedge clk) !rst_n ##1 rst_n && tvalid);
  cover_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && tvalid && tlast ##1 tvalid);
  cover_reset_while_valid :
  cover property (@(posedge clk) rst_n && tvalid ##1 !rst_n);

  // Cover counts for the end of the run
  int   beats;
  int   last_beats;
  int   clock_zero_beats;
  int   back_to_back;
  int   resets_while_valid;
  logic previous_last;
  logic previous_valid;
  logic previous_rst_n;

  initial begin
    beats = 0;
    last_beats = 0;
    clock_zero_beats = 0;
    back_to_back = 0;
    resets_while_valid = 0;
    previous_last = 1'b0;
    previous_valid = 1'b0;
    previous_rst_n = 1'b0;
  end

  always @(posedge clk) begin
    previous_last  <= rst_n && tvalid && tlast;
    previous_valid <= rst_n && tvalid;
    previous_rst_n <= rst_n;
    if (!rst_n) begin
      if (previous_valid) resets_while_valid <= resets_while_valid + 1;
    end else if (tvalid && tready) begin
      beats <= beats + 1;
      if (tlast) last_beats <= last_beats + 1;
      if (!previous_rst_n) clock_zero_beats <= clock_zero_beats + 1;
      if (previous_last) back_to_back <= back_to_back + 1;
    end
  end

  final begin
    $display("[tb] cover analyzer axis: %0d beats, %0d with tlast, %0d back-to-back records",
             beats, last_beats, back_to_back);
    $display("[tb] cover analyzer axis: %0d beats in clock 0, %0d resets with a beat offered",
             clock_zero_beats, resets_while_valid);
  end

endmodule
