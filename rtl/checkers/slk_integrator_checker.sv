// Gate integrator checker

module slk_integrator_checker
  import slk_pkg::*;
#(
    parameter int unsigned SLOTS = OPEN_DEPTH,
    parameter int unsigned POINTER_W = 4,
    parameter int unsigned BANKS = 2
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic            [POINTER_W-1:0] held,
    input logic                            trigger_valid,
    input slk_tick_stamp_t                 trigger_stamp,
    input logic                            accept,
    input logic                            lost,
    input logic                            queue_full,
    input logic                            events_valid,
    input logic                            events_ready,
    input slk_event_t                      events_payload,
    input logic            [    BANKS-1:0] bank_writing,
    input logic                            read_valid,
    input logic                            read_bank,
    input logic                            engine_start,
    input logic                            engine_done,
    input logic                            engine_busy,
    input logic                            engine_take,
    input slk_tick_t                       candidate_distance
);

  localparam int unsigned RING_W = POINTER_W;
  localparam int unsigned RING = 1 << RING_W;
  localparam int unsigned READS = 4;
  localparam int unsigned READ_COUNT_W = 3;
  localparam int unsigned READ_WINDOW = 16;

  localparam slk_sum_t SUM_MAX = {1'b0, {(SUM_W - 1) {1'b1}}};
  localparam slk_sum_t SUM_MIN = {1'b1, {(SUM_W - 1) {1'b0}}};

  slk_tick_stamp_t [        RING-1:0] stamp_ring_q;
  logic            [      RING_W-1:0] ring_write_q;
  logic            [      RING_W-1:0] ring_read_q;
  logic            [      RING_W-1:0] ring_count;
  logic            [READ_COUNT_W-1:0] read_count_q;
  logic                               release_event;

  assign release_event = events_valid && events_ready;
  assign ring_count = ring_write_q - ring_read_q;

  // Record the stamp of every accepted trigger in arrival order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_write_q <= '0;
      ring_read_q  <= '0;
    end else begin
      if (accept) begin
        stamp_ring_q[ring_write_q] <= trigger_stamp;
        ring_write_q <= ring_write_q + 1'b1;
      end
      if (release_event) begin
        ring_read_q <= ring_read_q + 1'b1;
      end
    end
  end

  // Count the reads of each closing event
  always_ff @(posedge clk) begin
    if (!rst_n || engine_start) begin
      read_count_q <= '0;
    end else if (read_valid) begin
      read_count_q <= read_count_q + 1'b1;
    end
  end

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled, and an attempt that
  // looks back needs the clocks it reads out of reset.

  // Queue bounds
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> held <= POINTER_W'(SLOTS))
  else $error("slk_integrator: %0d events held", held);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> queue_full == (held == POINTER_W'(SLOTS)))
  else $error("slk_integrator: queue_full disagrees with the held count");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> lost == (trigger_valid && queue_full))
  else $error("slk_integrator: trigger lost while the queue has room");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> ring_count == held)
  else $error("slk_integrator: %0d events held, %0d accepted and not sent", held, ring_count);

  // Events leave once each and in trigger order
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && release_event |-> ring_count != '0)
  else $error("slk_integrator: event sent with nothing held");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && release_event |-> events_payload.stamp == stamp_ring_q[ring_read_q])
  else
    $error(
        "slk_integrator: event stamp %0h out of trigger order, expected %0h",
        events_payload.stamp,
        stamp_ring_q[ring_read_q]
    );

  // Output handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && events_valid && !events_ready |=> events_valid && $stable(
      events_payload
  ))
  else $error("slk_integrator: event changed or withdrawn while not taken");

  // Delay line access
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !(read_valid && bank_writing[read_bank]))
  else $error("slk_integrator: read of bank %0d while it is written", read_bank);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && engine_start |-> candidate_distance < slk_tick_t'(DL_DEPTH - READ_WINDOW))
  else $error("slk_integrator: gate start %0d samples old at close", candidate_distance);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && engine_done |-> read_count_q == READ_COUNT_W'(READS))
  else $error("slk_integrator: %0d delay-line reads for one event", read_count_q);

  // Engine handshake
  // A waiting event starts in the clock after a take, so the engine must be idle by then.
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && engine_take |=> !engine_busy)
  else $error("slk_integrator: gate-sum engine still busy in the clock after a take");

  // Saturated sums sit at a limit
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && events_valid && events_payload.flags[FLAG_SAT_SHORT]
      |-> events_payload.short_sum inside {SUM_MAX, SUM_MIN})
  else $error("slk_integrator: short sum flagged saturated inside its range");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && events_valid && events_payload.flags[FLAG_SAT_TAIL]
      |-> events_payload.tail_sum inside {SUM_MAX, SUM_MIN})
  else $error("slk_integrator: tail sum flagged saturated inside its range");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && events_valid && events_payload.flags[FLAG_SAT_TOTAL]
      |-> events_payload.total_sum inside {SUM_MAX, SUM_MIN})
  else $error("slk_integrator: total sum flagged saturated inside its range");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && events_valid |-> events_payload.flags[FLAG_RATIO_INVALID] == 1'b0
      && events_payload.flags[FLAG_W-1:FLAG_AFTER_LOSS+1] == '0)
  else $error("slk_integrator: flag %0h set that the channel never sets", events_payload.flags);

endmodule

bind slk_integrator slk_integrator_checker #(
    .SLOTS(SLOTS),
    .POINTER_W(POINTER_W),
    .BANKS(BANKS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .held(held),
    .trigger_valid(trigger.valid),
    .trigger_stamp({trigger.sample_tick, trigger.fraction}),
    .accept(accept),
    .lost(lost),
    .queue_full(queue_full),
    .events_valid(events.valid),
    .events_ready(events.ready),
    .events_payload(events.payload),
    .bank_writing(bank_writing),
    .read_valid(read_valid),
    .read_bank(read_bank),
    .engine_start(engine_start),
    .engine_done(engine_done),
    .engine_busy(engine_busy),
    .engine_take(engine_take),
    .candidate_distance(candidate_distance_q)
);
