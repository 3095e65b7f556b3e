// Multiplicity analyzer histogram checker

module slk_analyzer_histogram_checker
  import slk_analyzer_pkg::*;
#(
    parameter int unsigned BINS = MULT_BINS,
    parameter int unsigned VALUE_WIDTH = BIN_VALUE_W,
    parameter int unsigned WORDS = 128,
    parameter int unsigned WORD_W = 64
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     increment_valid,
    input logic                     increment_ready,
    input logic [  BIN_INDEX_W-1:0] increment_bin,
    input logic                     read_request,
    input logic [  BIN_INDEX_W-1:0] read_bin,
    input logic                     read_valid,
    input logic [  BIN_VALUE_W-1:0] read_data,
    input logic                     clear,
    input logic                     saturated,
    input logic                     idle,
    input logic                     write_enable,
    input logic [$clog2(WORDS)-1:0] write_address,
    input logic [       WORD_W-1:0] write_data
);

  localparam int unsigned LANES = WORD_W / BIN_VALUE_W;
  localparam int unsigned WRITE_DELAY = 2;
  localparam int unsigned SATURATED_DELAY = 3;
  localparam int unsigned SUM_W = 48;
  localparam int unsigned CLEAR_COUNT_W = $clog2(WORDS + 1);

  typedef logic [VALUE_WIDTH-1:0] value_t;
  typedef logic [SUM_W-1:0] sum_t;

  // Sum the bins of one word
  function automatic sum_t word_sum(input logic [WORD_W-1:0] word);
    sum_t total;
    total = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      total += SUM_W'(word[lane*BIN_VALUE_W+:VALUE_WIDTH]);
    end
    return total;
  endfunction

  // Find bits above the bin width in any lane
  localparam logic [BIN_VALUE_W-1:0] UPPER_BITS = ~BIN_VALUE_W'((64'd1 << VALUE_WIDTH) - 64'd1);

  function automatic logic word_clean(input logic [WORD_W-1:0] word);
    logic clean;
    clean = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if ((word[lane*BIN_VALUE_W+:BIN_VALUE_W] & UPPER_BITS) != '0) begin
        clean = 1'b0;
      end
    end
    return clean;
  endfunction

  logic accept;

  always_comb begin
    accept = increment_valid && increment_ready;
  end

  // Delay lines of requests, accepts and expected effects
  logic   [HOST_READ_LATENCY-1:0] request_delay_q;
  logic   [      WRITE_DELAY-1:0] accept_delay_q;
  logic   [      WRITE_DELAY-1:0] grow_delay_q;
  logic   [  SATURATED_DELAY-1:0] full_delay_q;
  logic                           grow;
  logic                           full;

  // Shadow bins from the accepted increments alone
  value_t                         shadow_q        [ BINS];
  logic   [    CLEAR_COUNT_W-1:0] clear_count_q;
  logic                           tracking_q;

  // Mirror of the RAM words from the write port
  logic   [           WORD_W-1:0] mirror_q        [WORDS];
  sum_t                           mirror_sum_q;
  sum_t                           expected_sum_q;

  always_comb begin
    full = accept && shadow_q[increment_bin[$clog2(BINS)-1:0]] == '1;
    grow = accept && !full;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_delay_q <= '0;
      accept_delay_q <= '0;
      grow_delay_q <= '0;
      full_delay_q <= '0;
    end else begin
      request_delay_q <= {request_delay_q[HOST_READ_LATENCY-2:0], read_request};
      accept_delay_q <= {accept_delay_q[WRITE_DELAY-2:0], accept};
      grow_delay_q <= {grow_delay_q[WRITE_DELAY-2:0], grow && !clear};
      full_delay_q <= {full_delay_q[SATURATED_DELAY-2:0], full && !clear};
    end
  end

  // Start tracking after a sweep long enough to reach every word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_count_q <= '0;
      tracking_q <= 1'b0;
    end else if (clear) begin
      if (clear_count_q != CLEAR_COUNT_W'(WORDS)) begin
        clear_count_q <= clear_count_q + 1'b1;
      end
      tracking_q <= 1'b0;
    end else begin
      if (clear_count_q == CLEAR_COUNT_W'(WORDS)) begin
        tracking_q <= 1'b1;
      end
      clear_count_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      for (int bin = 0; bin < BINS; bin++) begin
        shadow_q[bin] <= '0;
      end
    end else if (accept && !full) begin
      shadow_q[increment_bin[$clog2(BINS)-1:0]] <= shadow_q[increment_bin[$clog2(BINS)-1:0]] + 1'b1;
    end
  end

  // Value each accepted increment must write, with its bin
  value_t                                      next_value;
  value_t [  WRITE_DELAY-1:0]                  value_delay_q;
  logic   [  WRITE_DELAY-1:0][BIN_INDEX_W-1:0] bin_delay_q;
  logic   [$clog2(WORDS)-1:0]                  expected_word;
  logic   [$clog2(LANES)-1:0]                  expected_lane;
  logic   [  BIN_VALUE_W-1:0]                  written_value;

  always_comb begin
    next_value = shadow_q[increment_bin[$clog2(BINS)-1:0]];
    if (!full) next_value = next_value + value_t'(1);
    expected_word = bin_delay_q[WRITE_DELAY-1][$clog2(LANES)+:$clog2(WORDS)];
    expected_lane = bin_delay_q[WRITE_DELAY-1][$clog2(LANES)-1:0];
    written_value = write_data[expected_lane*BIN_VALUE_W+:BIN_VALUE_W];
  end

  always_ff @(posedge clk) begin
    value_delay_q <= {value_delay_q[WRITE_DELAY-2:0], next_value};
    bin_delay_q   <= {bin_delay_q[WRITE_DELAY-2:0], increment_bin};
  end

  always_ff @(posedge clk) begin
    if (write_enable) begin
      mirror_q[write_address] <= write_data;
    end
    if (clear) begin
      mirror_sum_q   <= '0;
      expected_sum_q <= '0;
    end else begin
      if (write_enable) begin
        mirror_sum_q <= mirror_sum_q + word_sum(write_data) - word_sum(mirror_q[write_address]);
      end
      expected_sum_q <= expected_sum_q + SUM_W'(grow_delay_q[WRITE_DELAY-1]);
    end
  end

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled, and an attempt that
  // looks back needs the clocks it reads out of reset.

  // Increment handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && increment_valid && !increment_ready |=> increment_valid && $stable(
      increment_bin
  ))
  else $error("histogram: increment withdrawn or changed while not ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && increment_valid |-> 32'(increment_bin) < BINS)
  else $error("histogram: increment of bin %0d beyond %0d bins", increment_bin, BINS);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> increment_ready == !read_request)
  else $error("histogram: ready %0d with read request %0d", increment_ready, read_request);

  // Host reads
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && read_request |-> 32'(read_bin) < BINS)
  else $error("histogram: host read of bin %0d beyond %0d bins", read_bin, BINS);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> read_valid == request_delay_q[HOST_READ_LATENCY-1])
  else
    $error(
        "histogram: read valid %0d not %0d clocks after a request", read_valid, HOST_READ_LATENCY
    );

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && read_valid && tracking_q |-> !$isunknown(
      read_data
  ))
  else $error("histogram: unknown read data");

  // Clear sweep
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && clear |-> !increment_valid && idle)
  else $error("histogram: increment offered or in flight during clear");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && clear |-> write_enable && write_data == '0)
  else $error("histogram: clear clock without a zero write");

  // Write back two clocks after each accept
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> write_enable == (clear || accept_delay_q[WRITE_DELAY-1]))
  else $error("histogram: write %0d not two clocks after an increment", write_enable);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && write_enable && tracking_q |-> word_clean(
      write_data
  ))
  else $error("histogram: bits above the bin width written to word %0d", write_address);

  // Each increment writes its bin plus one, or the maximum, whatever the forwarding
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && write_enable && !clear && tracking_q |-> write_address == expected_word
      && written_value == BIN_VALUE_W'(value_delay_q[WRITE_DELAY-1]))
  else
    $error(
        "histogram: word %0d written with %0d in lane %0d, %0d expected",
        write_address,
        written_value,
        expected_lane,
        value_delay_q[WRITE_DELAY-1]
    );

  // Pipeline state
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> idle == (accept_delay_q == '0))
  else $error("histogram: idle %0d with increments in flight %b", idle, accept_delay_q);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !$isunknown(
      {increment_ready, read_valid, saturated, idle, write_enable}
  ))
  else $error("histogram: unknown control output");

  // Conservation: the bins grow by one per increment below saturation
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && tracking_q |-> mirror_sum_q == expected_sum_q)
  else
    $error(
        "histogram: bins sum to %0d, %0d increments below saturation", mirror_sum_q, expected_sum_q
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && tracking_q |-> saturated == full_delay_q[SATURATED_DELAY-1])
  else $error("histogram: saturated %0d, expected %0d", saturated, full_delay_q[SATURATED_DELAY-1]);

endmodule

bind slk_analyzer_histogram slk_analyzer_histogram_checker #(
    .BINS(BINS),
    .VALUE_WIDTH(VALUE_WIDTH),
    .WORDS(WORDS),
    .WORD_W(WORD_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .increment_valid(increment.valid),
    .increment_ready(increment.ready),
    .increment_bin(increment.bin),
    .read_request(host.read_request),
    .read_bin(host.read_bin),
    .read_valid(host.read_valid),
    .read_data(host.read_data),
    .clear(host.clear),
    .saturated(host.saturated),
    .idle(host.idle),
    .write_enable(write_enable),
    .write_address(write_address),
    .write_data(write_data)
);
