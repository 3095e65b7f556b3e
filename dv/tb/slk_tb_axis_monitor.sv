// AXI4-Stream protocol assertions at the block's output

module slk_tb_axis_monitor (
    input logic         clk,
    input logic         rst_n,
    input logic         tvalid,
    input logic         tready,
    input logic [127:0] tdata,
    input logic         tlast
);

  logic beat_odd;

  // Track the beat within a record
  always_ff @(posedge clk) begin
    if (!rst_n) beat_odd <= 1'b0;
    else if (tvalid && tready) beat_odd <= !beat_odd;
  end

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tvalid)
  else $error("axis: tvalid while rst_n is low");

  quiet_at_clock_zero :
  assert property (@(posedge clk) !rst_n ##1 rst_n |-> !tvalid)
  else $error("axis: tvalid in the first clock after reset");

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled, and an attempt that
  // looks back needs the clocks it reads out of reset.

  // Beats hold under back-pressure
  held_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tlast
  ))
  else $error("axis: beat changed or withdrawn before the handshake");

  last_on_second_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && tvalid |-> tlast == beat_odd)
  else $error("axis: tlast not on the second beat of a record");

  known_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !$isunknown(tvalid))
  else $error("axis: tvalid unknown");

  known_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && tvalid |-> !$isunknown(
      tdata
  ) && !$isunknown(
      tlast
  ))
  else $error("axis: beat unknown");

  // Cover points
  cover_record :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && tvalid && tready && tlast);
  cover_stalled_beat :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && tvalid && !tready);
  cover_stalled_last :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && tvalid && !tready && tlast);
  cover_long_stall :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && (tvalid && !tready) [* 64]);
  cover_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && tvalid && tready && tlast ##1 tvalid && tready);
  cover_reset_while_valid :
  cover property (@(posedge clk) rst_n && tvalid ##1 !rst_n);

  // Cover counts for the end of the run
  int   records;
  int   stalled_beats;
  int   stalled_last_beats;
  int   stall_clocks;
  int   longest_stall;
  int   back_to_back;
  int   resets_while_valid;
  logic previous_last;
  logic previous_valid;

  initial begin
    records = 0;
    stalled_beats = 0;
    stalled_last_beats = 0;
    stall_clocks = 0;
    longest_stall = 0;
    back_to_back = 0;
    resets_while_valid = 0;
    previous_last = 1'b0;
    previous_valid = 1'b0;
  end

  always @(posedge clk) begin
    previous_last  <= rst_n && tvalid && tready && tlast;
    previous_valid <= rst_n && tvalid;
    if (!rst_n) begin
      stall_clocks <= 0;
      if (previous_valid) resets_while_valid <= resets_while_valid + 1;
    end else begin
      if (tvalid && tready && tlast) records <= records + 1;
      if (tvalid && !tready && stall_clocks == 0) begin
        stalled_beats <= stalled_beats + 1;
        if (tlast) stalled_last_beats <= stalled_last_beats + 1;
      end
      stall_clocks <= tvalid && !tready ? stall_clocks + 1 : 0;
      if (stall_clocks + 1 > longest_stall && tvalid && !tready) longest_stall <= stall_clocks + 1;
      if (previous_last && tvalid && tready) back_to_back <= back_to_back + 1;
    end
  end

  final begin
    $display("[tb] cover axis: %0d records, %0d back-to-back, %0d resets with a beat offered",
             records, back_to_back, resets_while_valid);
    $display("[tb] cover axis: %0d stalled beats, %0d of them last, longest stall %0d clocks",
             stalled_beats, stalled_last_beats, longest_stall);
  end

endmodule
