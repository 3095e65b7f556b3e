// Analyzer histogram formal harness

module slk_analyzer_histogram_formal
  import slk_analyzer_pkg::*;
#(
    parameter int unsigned BINS = 8,
    parameter int unsigned WORDS = 4,
    parameter int unsigned VALUE_WIDTH = 4,
    parameter bit CHECK_COVER = 1'b0
) (
    input logic                   clk,
    input logic                   increment_valid,
    input logic [BIN_INDEX_W-1:0] increment_bin,
    input logic                   read_request,
    input logic [BIN_INDEX_W-1:0] read_bin,
    input logic                   clear
);

  localparam int unsigned LANES = BINS / WORDS;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned WORD_ADDRESS_W = $clog2(WORDS);
  localparam int unsigned WORD_W = LANES * BIN_VALUE_W;
  localparam int unsigned SUM_W = 8;

  typedef logic [LANES-1:0][BIN_VALUE_W-1:0] word_t;
  typedef logic [VALUE_WIDTH-1:0] value_t;
  typedef logic [WORD_ADDRESS_W-1:0] word_address_t;
  typedef logic [LANE_W-1:0] lane_t;

  // Add one to a bin below its maximum
  function automatic word_t add_one(input word_t word, input lane_t lane);
    value_t value;
    word_t  result;
    value = word[lane][VALUE_WIDTH-1:0];
    result = word;
    result[lane] = '0;
    result[lane][VALUE_WIDTH-1:0] = (value == '1) ? value : value + value_t'(1);
    return result;
  endfunction

  // Sum the bins of a word and of the RAM
  function automatic logic [SUM_W-1:0] word_sum(input word_t word);
    logic [SUM_W-1:0] total;
    total = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      total += SUM_W'(word[lane][VALUE_WIDTH-1:0]);
    end
    return total;
  endfunction

  function automatic logic [SUM_W-1:0] bin_sum(input word_t [WORDS-1:0] words);
    logic [SUM_W-1:0] total;
    total = '0;
    for (int word = 0; word < WORDS; word++) begin
      total += word_sum(words[word]);
    end
    return total;
  endfunction

  // Reset in the first two clocks
  // The first reset clock may still write from the unreset pipeline, so the
  // shadow takes the RAM over in the second.
  logic [1:0] reset_count_q = 2'd0;
  logic rst_n;

  always_ff @(posedge clk) begin
    if (reset_count_q != 2'd2) reset_count_q <= reset_count_q + 2'd1;
  end

  assign rst_n = reset_count_q == 2'd2;

  slk_analyzer_increment_if increment ();
  slk_analyzer_host_if host ();

  always_comb begin
    increment.valid = increment_valid;
    increment.bin = increment_bin;
    host.read_request = read_request;
    host.read_bin = read_bin;
    host.clear = clear;
  end

  slk_analyzer_histogram #(
      .BINS(BINS),
      .VALUE_WIDTH(VALUE_WIDTH),
      .WORDS(WORDS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .increment(increment.sink),
      .host(host.histogram)
  );

  // Sources keep to the bins, and the registers clear only an idle histogram
  always_comb begin
    assume (!increment_valid || 32'(increment_bin) < BINS);
    assume (!read_request || 32'(read_bin) < BINS);
    assume (!clear || (rst_n && !increment_valid && host.idle));
  end

  // Follow every accepted increment to its write
  logic accept;
  logic [1:0] accept_q;
  logic [1:0][BIN_INDEX_W-1:0] bin_q;
  logic [SUM_W-1:0] grown_q;
  logic saturate_q;
  logic [WORDS-1:0] cleared_q;
  word_address_t saturate_word_q;
  word_address_t write_word;
  lane_t write_lane;

  always_comb begin
    accept = increment.valid && increment.ready;
    write_word = bin_q[1][LANE_W+:WORD_ADDRESS_W];
    write_lane = bin_q[1][LANE_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_q  <= '0;
      cleared_q <= '0;
    end else begin
      accept_q <= {accept_q[0], accept};
      if (clear) cleared_q[u_dut.clear_address_q] <= 1'b1;
    end
    bin_q <= {bin_q[0], increment_bin};
  end

  // Shadow of the RAM, written as the design should write it
  word_t [WORDS-1:0] shadow_q;
  word_t [WORDS-1:0] memory;

  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      memory[word] = u_dut.u_ram.memory[word];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_q <= memory;
      grown_q <= bin_sum(memory);
      saturate_q <= 1'b0;
    end else begin
      saturate_q <= 1'b0;
      saturate_word_q <= write_word;
      if (clear) begin
        shadow_q[u_dut.clear_address_q] <= '0;
        grown_q <= grown_q - word_sum(memory[u_dut.clear_address_q]);
      end else if (accept_q[1]) begin
        shadow_q[write_word] <= add_one(shadow_q[write_word], write_lane);
        if (shadow_q[write_word][write_lane][VALUE_WIDTH-1:0] == '1) begin
          saturate_q <= 1'b1;
        end else begin
          grown_q <= grown_q + SUM_W'(1);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // Writes two clocks after each accept, or a zero word of the sweep
      assert (u_dut.write_enable == (clear || accept_q[1]));
      assert (!clear || u_dut.write_data == '0);

      // Each increment writes its bin plus one, forwarded from the writes before
      assert (clear || !accept_q[1] || (u_dut.write_address == write_word
          && u_dut.write_data == add_one(
          shadow_q[write_word], write_lane
      )));

      // The RAM holds the shadow, and the bins grow by one per increment below saturation
      assert (memory == shadow_q);
      assert (bin_sum(memory) == grown_q);
      assert (host.saturated == saturate_q);
    end
  end

  // Forwarding state the pipeline relies on
  always_comb begin
    if (rst_n) begin
      assert (u_dut.stage1_valid_q == accept_q[0] && u_dut.stage2_valid_q == accept_q[1]);
      assert (!u_dut.last_write_valid_q || u_dut.last_write_data_q
          == shadow_q[u_dut.last_write_address_q]);
    end
  end

  // Reach forwarding from both earlier writes, and saturation of a cleared bin
  if (CHECK_COVER) begin : gen_cover
    always_comb begin
      cover (rst_n && accept_q[1] && u_dut.stage2_hit_newer_q && u_dut.stage2_hit_older_q);
      cover (rst_n && accept_q[1] && u_dut.stage2_hit_older_q && !u_dut.stage2_hit_newer_q);
      cover (rst_n && cleared_q[saturate_word_q] && host.saturated);
    end
  end

endmodule
