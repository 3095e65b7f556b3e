// Multiplicity analyzer histogram

module slk_analyzer_histogram
  import slk_analyzer_pkg::*;
#(
    parameter int unsigned BINS = MULT_BINS,
    parameter int unsigned VALUE_WIDTH = BIN_VALUE_W
) (
    input logic                          clk,
    input logic                          rst_n,
          slk_analyzer_increment_if.sink increment,
          slk_analyzer_host_if.histogram host
);

  localparam int unsigned WORDS = 128;
  localparam int unsigned WORD_ADDRESS_W = $clog2(WORDS);
  localparam int unsigned LANES = BINS / WORDS;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned SLOT_W = BIN_VALUE_W;
  localparam int unsigned WORD_W = LANES * SLOT_W;
  localparam int unsigned LOW_W = VALUE_WIDTH / 2;

  // Refuse shapes the macros cannot hold
  if ((BINS != 2 * WORDS && BINS != 4 * WORDS) || VALUE_WIDTH < 2
      || VALUE_WIDTH > BIN_VALUE_W) begin : gen_bad_shape
    $fatal(1, "slk_analyzer_histogram: BINS must be 256 or 512 and VALUE_WIDTH 2 to 32");
  end

  typedef logic [WORD_ADDRESS_W-1:0] word_address_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [LANES-1:0][SLOT_W-1:0] word_t;
  typedef logic [VALUE_WIDTH-1:0] value_t;

  // RAM ports
  logic                            read_enable;
  word_address_t                   read_address;
  logic          [     WORD_W-1:0] read_data;
  logic                            write_enable;
  word_address_t                   write_address;
  word_t                           write_data;

  // Writes of the last two clocks
  logic                            last_write_valid_q;
  word_address_t                   last_write_address_q;
  word_t                           last_write_data_q;
  word_t                           earlier_write_data_q;

  // Increment pipeline
  word_address_t                   increment_word;
  lane_t                           increment_lane;
  logic                            accept;
  logic                            stage1_valid_q;
  word_address_t                   stage1_word_q;
  lane_t                           stage1_lane_q;
  logic                            stage2_valid_q;
  word_address_t                   stage2_word_q;
  lane_t                           stage2_lane_q;
  logic                            stage2_hit_newer_q;
  logic                            stage2_hit_older_q;
  word_t                           ram_data_q;
  word_t                           base_word;
  value_t                          base_value;
  logic                            low_full;
  logic                            at_maximum;
  value_t                          next_value;
  word_t                           updated_word;

  // Host read pipeline
  word_address_t                   host_word;
  lane_t                           host_lane;
  logic                            host_valid_q;
  word_address_t                   host_word_q;
  lane_t                           host_lane_q;
  logic                            host_hit_q;
  logic                            host_hit_now;
  value_t                          host_bin_value;
  logic          [BIN_VALUE_W-1:0] host_value;

  // Clear sweep
  word_address_t                   clear_address_q;

  // Split each bin into its word and its lane
  always_comb begin
    increment_word = increment.bin[LANE_W+:WORD_ADDRESS_W];
    increment_lane = increment.bin[LANE_W-1:0];
    host_word = host.read_bin[LANE_W+:WORD_ADDRESS_W];
    host_lane = host.read_bin[LANE_W-1:0];
  end

  // Give the read port to a host read ahead of an increment
  always_comb begin
    increment.ready = !host.read_request;
    accept = increment.valid && !host.read_request;
    read_address = host.read_request ? host_word : increment_word;
  end

  // Skip a read of the word being written and forward its data later instead
  always_comb begin
    read_enable = (host.read_request || increment.valid)
        && !(write_enable && write_address == read_address);
  end

  slk_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk(clk),
      .read_enable(read_enable),
      .read_address(read_address),
      .read_data(read_data),
      .write_enable(write_enable),
      .write_address(write_address),
      .write_data(write_data)
  );

  // Move increments down the pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= accept;
      stage2_valid_q <= stage1_valid_q;
    end
  end

  // Carry the bin along and mark words written after its read
  always_ff @(posedge clk) begin
    stage1_word_q <= increment_word;
    stage1_lane_q <= increment_lane;
    stage2_word_q <= stage1_word_q;
    stage2_lane_q <= stage1_lane_q;
    stage2_hit_newer_q <= write_enable && write_address == stage1_word_q;
    stage2_hit_older_q <= last_write_valid_q && last_write_address_q == stage1_word_q;
    ram_data_q <= read_data;
  end

  // Take the newest copy of the word
  // The bin's value is picked lane first and apart from the whole word, which
  // keeps the wide select off the adder's path.
  always_comb begin
    if (stage2_hit_newer_q) begin
      base_word  = last_write_data_q;
      base_value = last_write_data_q[stage2_lane_q][VALUE_WIDTH-1:0];
    end else if (stage2_hit_older_q) begin
      base_word  = earlier_write_data_q;
      base_value = earlier_write_data_q[stage2_lane_q][VALUE_WIDTH-1:0];
    end else begin
      base_word  = ram_data_q;
      base_value = ram_data_q[stage2_lane_q][VALUE_WIDTH-1:0];
    end
  end

  // Add one in two halves unless the bin is at its maximum
  // The upper half adds one at the same time as the lower and takes it only
  // when the lower half is full, so no carry runs through both halves.
  always_comb begin
    low_full   = &base_value[LOW_W-1:0];
    at_maximum = low_full && &base_value[VALUE_WIDTH-1:LOW_W];
    next_value = base_value;
    if (!at_maximum) begin
      next_value[LOW_W-1:0] = base_value[LOW_W-1:0] + 1'b1;
    end
    if (low_full && !at_maximum) begin
      next_value[VALUE_WIDTH-1:LOW_W] = base_value[VALUE_WIDTH-1:LOW_W] + 1'b1;
    end
    updated_word = base_word;
    updated_word[stage2_lane_q] = '0;
    updated_word[stage2_lane_q][VALUE_WIDTH-1:0] = next_value;
  end

  // Write back the increment, or a zero word of the sweep
  always_comb begin
    if (host.clear) begin
      write_enable = 1'b1;
      write_address = clear_address_q;
      write_data = '0;
    end else begin
      write_enable = stage2_valid_q;
      write_address = stage2_word_q;
      write_data = updated_word;
    end
  end

  // Keep the last two writes for forwarding
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_write_valid_q <= 1'b0;
    end else begin
      last_write_valid_q <= write_enable;
    end
  end

  always_ff @(posedge clk) begin
    last_write_address_q <= write_address;
    last_write_data_q <= write_data;
    earlier_write_data_q <= last_write_data_q;
  end

  // Sweep the words while clear is held
  always_ff @(posedge clk) begin
    if (!rst_n || !host.clear) begin
      clear_address_q <= '0;
    end else begin
      clear_address_q <= clear_address_q + 1'b1;
    end
  end

  // Follow a host read to its data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_valid_q <= 1'b0;
      host.read_valid <= 1'b0;
    end else begin
      host_valid_q <= host.read_request;
      host.read_valid <= host_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    host_word_q <= host_word;
    host_lane_q <= host_lane;
    host_hit_q  <= write_enable && write_address == host_word;
  end

  // Take the newest copy of the bin: this clock's write, last clock's, or the RAM
  always_comb begin
    host_hit_now = write_enable && write_address == host_word_q;
    if (host_hit_now && !host.clear && host_lane_q == stage2_lane_q) begin
      host_bin_value = next_value;
    end else if (host_hit_now) begin
      host_bin_value = write_data[host_lane_q][VALUE_WIDTH-1:0];
    end else if (host_hit_q) begin
      host_bin_value = last_write_data_q[host_lane_q][VALUE_WIDTH-1:0];
    end else begin
      host_bin_value = read_data[host_lane_q*SLOT_W+:VALUE_WIDTH];
    end
    host_value = '0;
    host_value[VALUE_WIDTH-1:0] = host_bin_value;
  end

  always_ff @(posedge clk) begin
    if (host_valid_q) begin
      host.read_data <= host_value;
    end
  end

  // Report saturation and an empty pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host.saturated <= 1'b0;
      host.idle <= 1'b1;
    end else begin
      host.saturated <= stage2_valid_q && at_maximum && !host.clear;
      host.idle <= !(accept || stage1_valid_q);
    end
  end

endmodule
