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

  // Beats hold under back-pressure
  held_beat :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tlast
  ))
  else $error("axis: beat changed or withdrawn before the handshake");

  last_on_second_beat :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> tlast == beat_odd)
  else $error("axis: tlast not on the second beat of a record");

  known_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid))
  else $error("axis: tvalid unknown");

  known_beat :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(
      tdata
  ) && !$isunknown(
      tlast
  ))
  else $error("axis: beat unknown");

  // Cover points
  cover_record :
  cover property (@(posedge clk) disable iff (!rst_n) tvalid && tready && tlast);
  cover_stalled_beat :
  cover property (@(posedge clk) disable iff (!rst_n) tvalid && !tready);
  cover_stalled_last :
  cover property (@(posedge clk) disable iff (!rst_n) tvalid && !tready && tlast);
  cover_long_stall :
  cover property (@(posedge clk) disable iff (!rst_n) (tvalid && !tready) [* 64]);
  cover_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) tvalid && tready && tlast ##1 tvalid && tready);
  cover_reset_while_valid :
  cover property (@(posedge clk) rst_n && tvalid ##1 !rst_n);

endmodule
