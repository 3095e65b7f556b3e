// Histogram unit harness

`timescale 1ns / 1ps

module slk_analyzer_histogram_harness
  import slk_analyzer_pkg::*;
#(
    parameter int unsigned BINS = MULT_BINS,
    parameter int unsigned VALUE_WIDTH = BIN_VALUE_W,
    parameter int unsigned TRAFFIC_CLOCKS = 20000,
    parameter int unsigned ROUNDS = 2,
    parameter bit EXPECT_SATURATION = 1'b0,
    parameter string NAME = "histogram"
) (
    input  logic        clk,
    input  logic        rst_n,
    input  int unsigned seed,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned WORDS = 128;
  localparam int unsigned LANES = BINS / WORDS;
  localparam int unsigned SATURATED_DELAY = 3;
  localparam int unsigned PIPELINE_CLOCKS = 2;
  localparam int unsigned REPORT_EVERY = 5000;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam int unsigned PENDING_LIMIT = 8;
  localparam longint unsigned MAXIMUM = (64'd1 << VALUE_WIDTH) - 64'd1;

  localparam int unsigned MODE_RANDOM = 0;
  localparam int unsigned MODE_SAME_BIN = 1;
  localparam int unsigned MODE_SAME_WORD = 2;
  localparam int unsigned MODE_SWEEP = 3;
  localparam int unsigned MODE_HOT = 4;
  localparam int unsigned MODE_COUNT = 5;

  slk_analyzer_increment_if increment ();
  slk_analyzer_host_if host ();

  slk_analyzer_histogram #(
      .BINS(BINS),
      .VALUE_WIDTH(VALUE_WIDTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .increment(increment),
      .host(host)
  );

  // Reference bins, counted from the accepted increments alone
  longint unsigned reference[BINS];

  // Host reads waiting for data
  int unsigned pending_count;
  longint unsigned pending_clock[PENDING_LIMIT];
  int unsigned pending_bin[PENDING_LIMIT];
  longint unsigned pending_lower[PENDING_LIMIT];
  longint unsigned pending_upper[PENDING_LIMIT];

  // Monitor state and figures
  longint unsigned clock_count;
  logic held_offer;
  logic [SATURATED_DELAY-1:0] saturated_expected;
  logic [PIPELINE_CLOCKS-1:0] accepted_recent;
  int unsigned stall_run;
  int unsigned error_count;
  longint unsigned accepted_count;
  longint unsigned offered_clocks;
  longint unsigned read_count;
  longint unsigned fixed_read_count;
  longint unsigned saturated_count;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned stall_max;
  int unsigned stall_clocks;
  int unsigned saturated_bins;
  logic [BIN_INDEX_W-1:0] last_accepted_bin;

  assign errors = error_count;

  // Report a mismatch
  function automatic void fail(input string message);
    error_count++;
    if (error_count <= ERROR_LIMIT) begin
      $display("ERROR: %s clock %0d: %s", NAME, clock_count, message);
    end
  endfunction

  // Check every clock against the reference
  always @(posedge clk) begin
    logic accept;
    logic full;
    longint unsigned lower;
    int unsigned latency;
    if (!rst_n) begin
      clock_count = 0;
      pending_count = 0;
      held_offer = 1'b0;
      saturated_expected = '0;
      accepted_recent = '0;
      stall_run = 0;
    end else begin
      clock_count++;
      accept = increment.valid && increment.ready;
      full   = 1'b0;

      // Check the control outputs
      if ($isunknown({increment.ready, host.read_valid, host.saturated, host.idle})) begin
        fail("unknown control output");
      end
      if (increment.ready !== !host.read_request) begin
        fail($sformatf("ready %0d with read request %0d", increment.ready, host.read_request));
      end
      if (host.saturated !== saturated_expected[SATURATED_DELAY-1]) begin
        fail($sformatf(
             "saturated %0d, expected %0d", host.saturated, saturated_expected[SATURATED_DELAY-1]));
      end
      if (host.idle !== (accepted_recent == '0)) begin
        fail($sformatf("idle %0d with accepts %b in the last clocks", host.idle, accepted_recent));
      end

      // Zero the reference during clear
      if (host.clear) begin
        for (int bin = 0; bin < BINS; bin++) reference[bin] = 0;
      end

      // Take a host read before this clock's increment
      if (host.read_request) begin
        if (pending_count == PENDING_LIMIT) begin
          fail("too many host reads waiting");
        end else begin
          lower = reference[int'(host.read_bin)];
          pending_clock[pending_count] = clock_count;
          pending_bin[pending_count] = int'(host.read_bin);
          pending_lower[pending_count] = lower;
          pending_upper[pending_count] = lower;
          if (accept && increment.bin == host.read_bin && lower != MAXIMUM) begin
            pending_upper[pending_count] = lower + 1;
          end
          pending_count++;
        end
      end

      // Measure increment stalls
      if (increment.valid) offered_clocks++;
      if (increment.valid && !increment.ready) begin
        stall_run++;
        stall_clocks++;
      end else begin
        stall_run = 0;
      end
      if (stall_run > stall_max) stall_max = stall_run;

      // Count the increment in the reference
      if (accept) begin
        full = reference[int'(increment.bin)] == MAXIMUM;
        if (!full) reference[int'(increment.bin)]++;
        accepted_count++;
        last_accepted_bin = increment.bin;
      end
      if (host.saturated) saturated_count++;

      // Check returned data against its bounds
      if (host.read_valid) begin
        if (pending_count == 0) begin
          fail("read data without a request");
        end else begin
          latency = int'(clock_count - pending_clock[0]);
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          if (latency != HOST_READ_LATENCY) begin
            fail($sformatf("read of bin %0d returned after %0d clocks", pending_bin[0], latency));
          end
          if ($isunknown(
                  host.read_data
              ) || 64'(host.read_data) < pending_lower[0] ||
                  64'(host.read_data) > pending_upper[0]) begin
            fail($sformatf(
                 "bin %0d read %0d, expected %0d to %0d",
                 pending_bin[0],
                 host.read_data,
                 pending_lower[0],
                 pending_upper[0]
                 ));
          end
          read_count++;
          if (pending_lower[0] == pending_upper[0]) fixed_read_count++;
          for (int index = 1; index < PENDING_LIMIT; index++) begin
            pending_clock[index-1] = pending_clock[index];
            pending_bin[index-1]   = pending_bin[index];
            pending_lower[index-1] = pending_lower[index];
            pending_upper[index-1] = pending_upper[index];
          end
          pending_count--;
        end
      end
      for (int index = 0; index < int'(pending_count); index++) begin
        if (clock_count - pending_clock[index] > 64'(HOST_READ_LATENCY)) begin
          fail($sformatf("read of bin %0d never returned", pending_bin[index]));
          pending_clock[index] = clock_count;
        end
      end

      // Move the expectations on by one clock
      saturated_expected = {saturated_expected[SATURATED_DELAY-2:0], full};
      accepted_recent = {accepted_recent[PIPELINE_CLOCKS-2:0], accept};
      held_offer = increment.valid && !increment.ready;
    end
  end

  // Stimulus generator
  logic [63:0] random_state;

  function automatic logic [63:0] draw();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return random_state;
  endfunction

  function automatic int unsigned below(input int unsigned limit);
    logic [63:0] value;
    value = draw();
    return int'(value[62:0] % 63'(limit));
  endfunction

  // Traffic pattern of the current segment
  int unsigned mode;
  int unsigned valid_percent;
  int unsigned segment_left;
  int unsigned base_bin;
  int unsigned hot_bins[3];
  int unsigned read_gap;

  // Start a new segment of one pattern and one offer rate
  task automatic new_segment();
    int unsigned rates[4] = '{100, 90, 50, 15};
    mode = below(MODE_COUNT);
    valid_percent = rates[below(4)];
    segment_left = 8 + below(300);
    base_bin = below(BINS);
    for (int index = 0; index < 3; index++) hot_bins[index] = below(BINS);
  endtask

  // Pick the next bin of the pattern
  function automatic int unsigned next_bin();
    case (mode)
      MODE_SAME_BIN: return base_bin;
      MODE_SAME_WORD: return (base_bin / LANES) * LANES + below(LANES);
      MODE_SWEEP: begin
        base_bin = (base_bin + 1) % BINS;
        return base_bin;
      end
      MODE_HOT: return hot_bins[below(3)];
      default: return below(BINS);
    endcase
  endfunction

  // Pick a host read bin, mostly one that an increment is touching
  function automatic int unsigned read_target();
    int unsigned choice;
    choice = below(10);
    if (choice < 3) return int'(increment.bin) % BINS;
    if (choice < 5) return int'(last_accepted_bin) % BINS;
    if (choice < 7) return (int'(last_accepted_bin) % BINS / LANES) * LANES + below(LANES);
    return below(BINS);
  endfunction

  // Drive one clock of traffic
  task automatic traffic_clock(input bit offer);
    if (!held_offer) begin
      if (segment_left == 0) new_segment();
      segment_left--;
      increment.valid = offer && below(100) < valid_percent;
      increment.bin   = BIN_INDEX_W'(next_bin());
    end
    if (read_gap == 0) begin
      host.read_request = 1'b1;
      host.read_bin = BIN_INDEX_W'(read_target());
      read_gap = 2 + below(18);
    end else begin
      host.read_request = 1'b0;
      read_gap--;
    end
    @(negedge clk);
  endtask

  // Hold clear for the sweep
  task automatic clear_bins();
    host.clear = 1'b1;
    repeat (CLEAR_CLOCKS) @(negedge clk);
    host.clear = 1'b0;
  endtask

  // Read every bin with no traffic
  task automatic read_all();
    for (int bin = 0; bin < BINS; bin++) begin
      host.read_request = 1'b1;
      host.read_bin = BIN_INDEX_W'(bin);
      @(negedge clk);
      host.read_request = 1'b0;
      @(negedge clk);
    end
    repeat (HOST_READ_LATENCY + 1) @(negedge clk);
    if (pending_count != 0) fail("host reads left without data");
  endtask

  // Count the bins at their maximum
  function automatic int unsigned full_bins();
    int unsigned count;
    count = 0;
    for (int bin = 0; bin < BINS; bin++) begin
      if (reference[bin] == MAXIMUM) count++;
    end
    return count;
  endfunction

  initial begin
    done = 1'b0;
    error_count = 0;
    accepted_count = 0;
    offered_clocks = 0;
    read_count = 0;
    fixed_read_count = 0;
    saturated_count = 0;
    latency_min = '1;
    latency_max = 0;
    stall_max = 0;
    stall_clocks = 0;
    saturated_bins = 0;
    last_accepted_bin = '0;
    increment.valid = 1'b0;
    increment.bin = '0;
    host.read_request = 1'b0;
    host.read_bin = '0;
    host.clear = 1'b0;
    random_state = {32'h9E37_79B9, seed};
    for (int index = 0; index < 8; index++) void'(draw());
    segment_left = 0;
    read_gap = 4;

    @(negedge clk);
    while (!rst_n) @(negedge clk);

    for (int round = 1; round <= int'(ROUNDS); round++) begin
      // Clear and check every bin is zero
      $display("%s: round %0d clear", NAME, round);
      clear_bins();
      read_all();

      // Run increments and host reads together
      for (int clock = 1; clock <= int'(TRAFFIC_CLOCKS); clock++) begin
        traffic_clock(1'b1);
        if (clock % REPORT_EVERY == 0) begin
          $display(
              "%s: round %0d, %0d clocks, %0d increments, %0d reads, %0d saturated, %0d errors",
              NAME, round, clock, accepted_count, read_count, saturated_count, error_count);
        end
      end

      // Let a held offer go through, then stop
      while (held_offer) traffic_clock(1'b0);
      increment.valid   = 1'b0;
      host.read_request = 1'b0;
      repeat (PIPELINE_CLOCKS + 2) @(negedge clk);

      // Read back every bin exactly
      $display("%s: round %0d read back", NAME, round);
      read_all();
      saturated_bins += full_bins();
    end

    // Summarize the figures
    $display("%s: %0d increments in %0d offered clocks, %0d host reads (%0d with one exact value)",
             NAME, accepted_count, offered_clocks, read_count, fixed_read_count);
    $display(
        "%s: read latency %0d to %0d clocks, longest increment stall %0d clock(s), %0d stalled",
        NAME, latency_min, latency_max, stall_max, stall_clocks);
    $display("%s: %0d saturated pulses, %0d bins at their maximum of %0d", NAME, saturated_count,
             saturated_bins, MAXIMUM);
    if (stall_max > 1) fail($sformatf("increment stalled for %0d clocks", stall_max));
    if (EXPECT_SATURATION && (saturated_count == 0 || saturated_bins == 0)) begin
      fail("no bin reached its maximum");
    end
    if (!EXPECT_SATURATION && saturated_count != 0) fail("saturated without a full bin");
    done = 1'b1;
  end

endmodule
