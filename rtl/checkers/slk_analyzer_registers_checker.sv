// Analyzer registers checker

module slk_analyzer_registers_checker
  import slk_analyzer_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        psel,
    input logic                        penable,
    input logic                 [15:0] paddr,
    input logic                        pready,
    input logic                        pslverr,
    input logic                 [31:0] prdata,
    input logic                        irq,
    input logic                        enable,
    input logic                        running,
    input logic                        draining,
    input logic                        clearing,
    input logic                        done,
    input slk_analyzer_config_t        config_active,
    input logic                 [ 2:0] read_request,
    input logic                 [ 2:0] read_valid,
    input logic                 [ 2:0] clear,
    input logic                        start,
    input logic                        stop,
    input logic                        clear_command
);

  localparam int unsigned COUNT_W = 4;
  localparam int unsigned RUN_W = 10;

  logic               past_valid_q;
  logic [COUNT_W-1:0] access_count_q;
  logic               window_q;
  logic [COUNT_W-1:0] expected_wait;
  logic [        2:0] request_delay_q[HOST_READ_LATENCY];
  logic [  RUN_W-1:0] clear_run_q;

  // Count the clocks of the access phase
  // The kind of target is taken from the address in the first clock of the phase.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
      access_count_q <= '0;
      window_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
      if (!(psel && penable) || pready) begin
        access_count_q <= '0;
      end else begin
        if (access_count_q == '0) begin
          window_q <= paddr[15:12] == ADDR_HIST_RA[15:12];
        end
        access_count_q <= access_count_q + COUNT_W'(1);
      end
    end
  end

  assign expected_wait = (access_count_q == '0) ? COUNT_W'(paddr[15:12] == ADDR_HIST_RA[15:12]
      ? HISTOGRAM_WAIT_STATES : REGISTER_WAIT_STATES)
      : COUNT_W'(window_q ? HISTOGRAM_WAIT_STATES : REGISTER_WAIT_STATES);

  // Follow the host reads and the sweep since the last CLEAR
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < HOST_READ_LATENCY; stage++) begin
        request_delay_q[stage] <= '0;
      end
      clear_run_q <= '0;
    end else begin
      request_delay_q[0] <= read_request;
      for (int stage = 1; stage < HOST_READ_LATENCY; stage++) begin
        request_delay_q[stage] <= request_delay_q[stage-1];
      end
      if (clear_command) begin
        clear_run_q <= '0;
      end else if (clear[0]) begin
        clear_run_q <= clear_run_q + RUN_W'(1);
      end else begin
        clear_run_q <= '0;
      end
    end
  end

  // APB protocol
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr && prdata == '0 && !irq)
  else $error("registers: APB outputs or irq not low in reset");

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled, and an attempt that
  // looks back needs the clocks it reads out of reset.

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pready |-> psel && penable)
  else $error("registers: pready outside an access phase");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && psel && penable |-> pready == (access_count_q == expected_wait))
  else $error("registers: access to 0x%04h without its fixed wait states", paddr);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pslverr |-> pready && prdata == '0)
  else $error("registers: pslverr without pready or with data");

  // Histogram reads
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> $onehot0(read_request))
  else $error("registers: more than one histogram read requested");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && read_request != '0 |-> !clearing)
  else $error("registers: histogram read requested during the sweep");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> read_valid == request_delay_q[HOST_READ_LATENCY-1])
  else $error("registers: histogram data not %0d clocks after its request", HOST_READ_LATENCY);

  // Settings and cycle
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && past_valid_q && $past(
      enable
  ) |-> $stable(
      config_active
  ))
  else $error("registers: configuration changed while enabled");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && past_valid_q && $changed(
      enable
  ) |-> !$past(
      running
  ) && !$past(
      draining
  ))
  else $error("registers: ENABLE changed while running or draining");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !(running && draining))
  else $error("registers: running and draining together");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !(running && clearing))
  else $error("registers: running during the sweep");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && running |-> enable)
  else $error("registers: running while disabled");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && past_valid_q && $rose(
      done
  ) |-> $past(
      draining
  ) && !draining)
  else $error("registers: DONE set without the end of draining");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && past_valid_q && $rose(
      running
  ) |-> $past(
      start
  ))
  else $error("registers: RUNNING without START");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && past_valid_q && $fell(
      running
  ) |-> draining)
  else $error("registers: cycle ended without draining");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> $onehot0(
      {start, stop, clear_command}
  ))
  else $error("registers: more than one command taken in a clock");

  // Sweep
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> clear[0] == clear[1] && clear[0] == clear[2])
  else $error("registers: histograms cleared apart");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> clearing == clear[0])
  else $error("registers: CLEARING does not follow the sweep");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && past_valid_q && $fell(
      clear[0]
  ) |-> clear_run_q == RUN_W'(CLEAR_CLOCKS))
  else $error("registers: sweep ended %0d clocks after its last CLEAR", clear_run_q);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && past_valid_q && $rose(
      clear[0]
  ) |-> $past(
      clear_command
  ))
  else $error("registers: sweep without CLEAR");

endmodule

bind slk_analyzer_registers slk_analyzer_registers_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .paddr(paddr),
    .pready(pready),
    .pslverr(pslverr),
    .prdata(prdata),
    .irq(irq),
    .enable(control.enable),
    .running(control.running),
    .draining(cycle_q == CYCLE_DRAINING),
    .clearing(status_word[STATUS_CLEARING]),
    .done(sticky_q[0]),
    .config_active(control.config_active),
    .read_request({host_rossi.read_request, host_a.read_request, host_ra.read_request}),
    .read_valid({host_rossi.read_valid, host_a.read_valid, host_ra.read_valid}),
    .clear({host_rossi.clear, host_a.clear, host_ra.clear}),
    .start(start_q),
    .stop(stop_q),
    .clear_command(clear_q)
);
