// Register file checker

module slk_registers_checker #(
    parameter int unsigned NUM_CHANNELS = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    psel,
    input logic                    penable,
    input logic                    pready,
    input logic                    pslverr,
    input logic [            31:0] prdata,
    input logic [NUM_CHANNELS-1:0] apply_pending,
    input logic [NUM_CHANNELS-1:0] apply_copy,
    input logic [NUM_CHANNELS-1:0] channel_idle,
    input logic [NUM_CHANNELS-1:0] applied,
    input logic                    sync_arm,
    input logic                    sync_armed,
    input logic                    sync_loaded,
    input logic                    sync_missed,
    input logic                    status_loaded,
    input logic                    status_missed
);

  localparam int unsigned WAIT_STATES = 2;

  logic [1:0] access_count_q;
  logic past_valid_q;
  logic [NUM_CHANNELS-1:0] copy_q;
  logic arm_q;
  logic armed_q;
  logic loaded_q;
  logic missed_q;
  logic status_loaded_q;
  logic status_missed_q;

  // Count the clocks of the access phase and remember the copies
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_count_q <= '0;
      past_valid_q <= 1'b0;
      copy_q <= '0;
    end else begin
      past_valid_q <= 1'b1;
      copy_q <= apply_copy;
      if (!(psel && penable) || pready) begin
        access_count_q <= '0;
      end else if (access_count_q != 2'(WAIT_STATES)) begin
        access_count_q <= access_count_q + 2'd1;
      end
    end
  end

  // Remember the sync arm and results
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arm_q <= 1'b0;
      armed_q <= 1'b0;
      loaded_q <= 1'b0;
      missed_q <= 1'b0;
      status_loaded_q <= 1'b0;
      status_missed_q <= 1'b0;
    end else begin
      arm_q <= sync_arm;
      armed_q <= sync_armed;
      loaded_q <= sync_loaded;
      missed_q <= sync_missed;
      status_loaded_q <= status_loaded;
      status_missed_q <= status_missed;
    end
  end

  // Check the APB protocol
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr && prdata == '0)
  else $error("registers: APB outputs not low in reset");

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled, and an attempt that
  // looks back needs the clocks it reads out of reset.

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pready |-> psel && penable)
  else $error("registers: pready outside an access phase");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && psel && penable |-> pready == (access_count_q == 2'(WAIT_STATES)))
  else $error("registers: access phase without exactly %0d wait states", WAIT_STATES);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pslverr |-> pready)
  else $error("registers: pslverr without pready");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pslverr |-> prdata == '0)
  else $error("registers: failed access returns data");

  // Check the apply copy of every channel
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> (apply_copy & ~(apply_pending & channel_idle)) == '0)
  else
    $error(
        "registers: channels %b copied without a pending, idle channel",
        apply_copy & ~(apply_pending & channel_idle)
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> (apply_pending & channel_idle & ~apply_copy) == '0)
  else
    $error(
        "registers: channels %b idle with apply pending but no copy",
        apply_pending & channel_idle & ~apply_copy
    );

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && past_valid_q |-> applied == copy_q)
  else
    $error(
        "registers: channels %b applied strobe not one clock after the copy", applied ^ copy_q
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && past_valid_q |-> (copy_q & apply_pending) == '0)
  else $error("registers: channels %b still pending after their copy", copy_q & apply_pending);

  // Check that STATUS shows the arm's use and its result in the same clock
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && armed_q && !sync_armed && !arm_q |-> sync_loaded || sync_missed)
  else $error("registers: SYNC_ARMED cleared without a sync result");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (sync_loaded || sync_missed) |-> !sync_armed || arm_q)
  else $error("registers: sync result while the used arm still shows");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> (!sync_loaded || status_loaded) && (!sync_missed || status_missed))
  else $error("registers: sync result not in STATUS in its strobe clock");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && past_valid_q |-> (!loaded_q || status_loaded) && (!missed_q || status_missed))
  else $error("registers: sync result not held after its strobe clock");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && past_valid_q |-> (status_loaded_q || !status_loaded || sync_loaded)
                                && (status_missed_q || !status_missed || sync_missed))
  else $error("registers: sync result in STATUS without a strobe");

endmodule

bind slk_registers slk_registers_checker #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pready(pready),
    .pslverr(pslverr),
    .prdata(prdata),
    .apply_pending(apply_pending_q),
    .apply_copy(apply_copy),
    .channel_idle(channel_idle),
    .applied(applied_q),
    .sync_arm(sync_arm),
    .sync_armed(sync_armed),
    .sync_loaded(sync_loaded),
    .sync_missed(sync_missed),
    .status_loaded(status_sync_loaded),
    .status_missed(status_sync_missed)
);
