// Channel checker

module slk_channel_checker
  import slk_pkg::*;
#(
    parameter int unsigned BANKS = 2
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         enable,
    input logic                         quiet,
    input logic                         mark_valid,
    input logic                         trigger_valid,
    input logic             [BANKS-1:0] ram_enable,
    input slk_chan_strobe_t             strobe
);

  // The last sample of an on channel can still be in the conditioner's input
  // register when the channel is first seen off and idle. Its pile-up mark is the
  // latest output, 5 clocks later (beat, three detector stages, mark register),
  // so the quiet state is checked from the sixth clock on.
  localparam int unsigned SETTLE_CLOCKS = 6;

  // Longest drain of an off channel in the specification
  localparam int unsigned DRAIN_CLOCKS = 512;

  localparam int unsigned COUNT_W = $clog2(DRAIN_CLOCKS + 1);
  localparam logic [COUNT_W-1:0] COUNT_MAX = COUNT_W'(DRAIN_CLOCKS);

  logic [COUNT_W-1:0] stopped_q;
  logic [COUNT_W-1:0] off_q;
  logic               moving;

  // Count clocks off and idle, and clocks off
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stopped_q <= '0;
      off_q <= '0;
    end else begin
      if (enable || !quiet) begin
        stopped_q <= '0;
      end else if (stopped_q != COUNT_MAX) begin
        stopped_q <= stopped_q + COUNT_W'(1);
      end

      if (enable) begin
        off_q <= '0;
      end else if (off_q != COUNT_MAX) begin
        off_q <= off_q + COUNT_W'(1);
      end
    end
  end

  assign moving = mark_valid || trigger_valid || ram_enable != '0 || strobe != '0;

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled, and an attempt that
  // looks back needs the clocks it reads out of reset.

  // An off channel with nothing in flight holds still
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && stopped_q >= COUNT_W'(SETTLE_CLOCKS) |-> !moving)
  else
    $error(
        "channel: off and idle for %0d clocks, yet mark %0d, trigger %0d, RAM enables %b, strobes %b",
        stopped_q,
        mark_valid,
        trigger_valid,
        ram_enable,
        strobe
    );

  // An off channel drains within the bound
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && off_q == COUNT_MAX |-> quiet)
  else $error("channel: still busy %0d clocks after it was switched off", DRAIN_CLOCKS);

endmodule

bind slk_channel slk_channel_checker #(
    .BANKS(BANKS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .enable(ctrl.enable),
    .quiet(quiet),
    .mark_valid(marks.valid),
    .trigger_valid(triggers.valid),
    .ram_enable(ram_enable),
    .strobe(strobe)
);
