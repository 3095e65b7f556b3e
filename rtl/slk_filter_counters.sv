// Filter counters

module slk_filter_counters
  import slk_filter_pkg::*;
#(
    parameter  int unsigned CHANNEL_COUNT_W = FILTER_CHANNEL_COUNT_W,
    localparam int unsigned INDEX_W         = $bits(slk_filter_counter_e)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic [FILTER_COUNTER_COUNT-1:0] increment,
    input  logic                            channel_crosstalk,
    input  logic                            channel_vetoed,
    input  logic [    FILTER_CHANNEL_W-1:0] channel,
    input  logic [             INDEX_W-1:0] read_counter,
    input  logic                            hold,
    output logic [                    31:0] read_low,
    output logic [                    31:0] read_holding,
    input  logic [    FILTER_CHANNEL_W-1:0] read_channel,
    input  logic                            read_vetoed,
    output logic [                    31:0] read_count
);

  localparam int unsigned HALF_W = FILTER_COUNTER_W / 2;

  // Refuse sizes that the register words cannot show
  if (HALF_W != 32 || CHANNEL_COUNT_W < 1 || CHANNEL_COUNT_W > 32) begin : gen_bad_size
    $fatal(1, "slk_filter_counters: counters must be 64 bits and channel counts 1 to 32 bits");
  end

  typedef logic [CHANNEL_COUNT_W-1:0] channel_count_t;

  // Global counters
  // Each counter is split into halves with a carry flop between them, because a 64-bit add
  // does not fit the clock. Its value in a clock is low + 2^32 (high + carry).
  logic           [FILTER_COUNTER_COUNT-1:0][HALF_W-1:0] low_q;
  logic           [FILTER_COUNTER_COUNT-1:0]             carry_q;
  logic           [FILTER_COUNTER_COUNT-1:0][HALF_W-1:0] high_q;
  logic           [              HALF_W-1:0]             holding_q;
  logic                                                  holding_carry_q;
  logic           [              HALF_W-1:0]             selected_high;
  logic                                                  selected_carry;

  // Per-channel counts and the stage that reads them a clock ahead of the add
  channel_count_t [     FILTER_CHANNELS-1:0]             crosstalk_q;
  channel_count_t [     FILTER_CHANNELS-1:0]             vetoed_q;
  logic                                                  stage_crosstalk_q;
  logic                                                  stage_vetoed_q;
  logic           [    FILTER_CHANNEL_W-1:0]             stage_channel_q;
  channel_count_t                                        stage_crosstalk_count_q;
  channel_count_t                                        stage_vetoed_count_q;
  channel_count_t                                        crosstalk_next;
  channel_count_t                                        vetoed_next;

  // Add one, stopping at the largest count
  function automatic channel_count_t saturating_increment(input channel_count_t value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  // Count the events
  // The low half carries only when it is all ones and counts, so the carry needs no adder.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_q   <= '0;
      carry_q <= '0;
      high_q  <= '0;
    end else begin
      for (int counter = 0; counter < FILTER_COUNTER_COUNT; counter++) begin
        if (increment[counter]) begin
          low_q[counter] <= low_q[counter] + 1'b1;
        end
        carry_q[counter] <= increment[counter] && low_q[counter] == '1;
        if (carry_q[counter]) begin
          high_q[counter] <= high_q[counter] + 1'b1;
        end
      end
    end
  end

  // Pick the addressed counter
  // The loop leaves the index past the last counter reading 0, where an indexed read would not.
  always_comb begin
    read_low = '0;
    selected_high = '0;
    selected_carry = 1'b0;
    for (int counter = 0; counter < FILTER_COUNTER_COUNT; counter++) begin
      if (read_counter == INDEX_W'(counter)) begin
        read_low = low_q[counter];
        selected_high = high_q[counter];
        selected_carry = carry_q[counter];
      end
    end
  end

  // Hold the high word of the counter whose low word is read
  // A carry in flight is added in the next clock, well before the high word can be read.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holding_q <= '0;
      holding_carry_q <= 1'b0;
    end else if (hold) begin
      holding_q <= selected_high;
      holding_carry_q <= selected_carry;
    end else if (holding_carry_q) begin
      holding_q <= holding_q + 1'b1;
      holding_carry_q <= 1'b0;
    end
  end

  assign read_holding = holding_q;

  // Take the addressed channel's counts
  // One incrementer of each kind serves every channel. Verdicts come at least two clocks
  // apart, so a count is written back before the next strobe reads it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_crosstalk_q <= 1'b0;
      stage_vetoed_q <= 1'b0;
      stage_channel_q <= '0;
      stage_crosstalk_count_q <= '0;
      stage_vetoed_count_q <= '0;
    end else begin
      stage_crosstalk_q <= channel_crosstalk;
      stage_vetoed_q <= channel_vetoed;
      if (channel_crosstalk || channel_vetoed) begin
        stage_channel_q <= channel;
        stage_crosstalk_count_q <= crosstalk_q[channel];
        stage_vetoed_count_q <= vetoed_q[channel];
      end
    end
  end

  // Count and write back
  assign crosstalk_next = saturating_increment(stage_crosstalk_count_q);
  assign vetoed_next = saturating_increment(stage_vetoed_count_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crosstalk_q <= '0;
      vetoed_q <= '0;
    end else begin
      for (int index = 0; index < FILTER_CHANNELS; index++) begin
        if (stage_crosstalk_q && stage_channel_q == FILTER_CHANNEL_W'(index)) begin
          crosstalk_q[index] <= crosstalk_next;
        end
        if (stage_vetoed_q && stage_channel_q == FILTER_CHANNEL_W'(index)) begin
          vetoed_q[index] <= vetoed_next;
        end
      end
    end
  end

  // Read one channel count
  assign read_count = read_vetoed ? 32'(vetoed_q[read_channel]) : 32'(crosstalk_q[read_channel]);

endmodule
