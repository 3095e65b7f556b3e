// Event processor

module slk_event_processor
  import slk_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = NUM_CHANNELS_MAX
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  slk_time_t              now,
           slk_event_if.sink       events    [NUM_CHANNELS],
           slk_record_if.source    records,
           slk_table_if.table_side thresholds,
    output logic                   busy
);

  // An event granted in clock g leaves as a record in clock g + LATENCY, and its
  // threshold lookup is made in clock g + LOOKUP_STAGE.
  localparam int unsigned LATENCY = 7;
  localparam int unsigned LOOKUP_STAGE = 3;
  localparam int unsigned RATIO_STAGE = 6;
  localparam int unsigned AGE_STAGE = RATIO_STAGE - 3;
  localparam int unsigned HALF_W = TIME_W / 2;
  localparam int unsigned INVALID_MASK = (1 << FLAG_SAT_SHORT) | (1 << FLAG_SAT_TAIL)
      | (1 << FLAG_SAT_TOTAL) | (1 << FLAG_RATIO_INVALID);

  // Refuse more channels than a record can name
  if (NUM_CHANNELS < 1 || NUM_CHANNELS > NUM_CHANNELS_MAX) begin : gen_bad_channels
    $fatal(1, "slk_event_processor: NUM_CHANNELS must be 1 to %0d", NUM_CHANNELS_MAX);
  end

  // Flatten the channel ports
  logic       [NUM_CHANNELS-1:0] request;
  logic       [NUM_CHANNELS-1:0] grant;
  slk_event_t [NUM_CHANNELS-1:0] offered;

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_port
    assign request[channel] = events[channel].valid;
    assign offered[channel] = events[channel].payload;
    assign events[channel].ready = grant[channel];
  end

  // Grant one channel per clock
  logic                 granted;
  logic [CHANNEL_W-1:0] grant_index;

  slk_arbiter #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .INDEX_W(CHANNEL_W)
  ) u_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(request),
      .grant(grant),
      .granted(granted),
      .grant_index(grant_index)
  );

  // Select the granted event
  logic       [$bits(slk_event_t)-1:0] chosen_bits;
  slk_event_t                          chosen;

  always_comb begin
    chosen_bits = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      chosen_bits = chosen_bits | ({$bits(slk_event_t) {grant[channel]}} & offered[channel]);
    end
    chosen = chosen_bits;
  end

  // Stage valid bits, index 0 is the captured event
  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], granted};
    end
  end

  // Event fields that ride along with the ratio
  slk_event_t [RATIO_STAGE-1:0]                event_q;
  logic       [RATIO_STAGE-1:0][CHANNEL_W-1:0] channel_q;

  always_ff @(posedge clk) begin
    event_q[0]   <= chosen;
    channel_q[0] <= grant_index;
    for (int stage = 1; stage < RATIO_STAGE; stage++) begin
      event_q[stage]   <= event_q[stage-1];
      channel_q[stage] <= channel_q[stage-1];
    end
  end

  // Ratio and bin
  logic [  BIN_W-1:0] bin;
  logic [RATIO_W-1:0] ratio;
  logic               ratio_invalid;

  slk_ratio u_ratio (
      .clk(clk),
      .total_sum(event_q[0].total_sum),
      .tail_sum(event_q[0].tail_sum),
      .bin_base(thresholds.bin_base),
      .bin(bin),
      .ratio(ratio),
      .ratio_invalid(ratio_invalid)
  );

  // Look up the thresholds of the channel and bin
  logic        lookup;
  logic [31:0] lookup_data;
  logic        active_bank;
  logic        bank_valid;

  assign lookup = valid_q[LOOKUP_STAGE-1];

  slk_threshold_table u_table (
      .clk(clk),
      .rst_n(rst_n),
      .thresholds(thresholds),
      .lookup(lookup),
      .lookup_address({channel_q[LOOKUP_STAGE-1], bin}),
      .lookup_data(lookup_data),
      .active_bank(active_bank),
      .bank_valid(bank_valid)
  );

  // Carry the bin and bank to the class stage
  logic [  BIN_W-1:0] bin_q3;
  logic               bank_q3;
  logic               bank_valid_q3;
  logic [  BIN_W-1:0] bin_q4;
  logic               bank_q4;
  logic               bank_valid_q4;
  logic [RATIO_W-1:0] low_q4;
  logic [RATIO_W-1:0] high_q4;
  logic [  BIN_W-1:0] bin_q5;
  logic               bank_q5;
  logic               bank_valid_q5;
  logic [RATIO_W-1:0] low_q5;
  logic [RATIO_W-1:0] high_q5;

  always_ff @(posedge clk) begin
    bin_q3 <= bin;
    bank_q3 <= active_bank;
    bank_valid_q3 <= bank_valid;
    bin_q4 <= bin_q3;
    bank_q4 <= bank_q3;
    bank_valid_q4 <= bank_valid_q3;
    low_q4 <= lookup_data[RATIO_W-1:0];
    high_q4 <= lookup_data[2*RATIO_W-1:RATIO_W];
    bin_q5 <= bin_q4;
    bank_q5 <= bank_q4;
    bank_valid_q5 <= bank_valid_q4;
    low_q5 <= low_q4;
    high_q5 <= high_q4;
  end

  // Count the sample tick of the next clock. The channels count the same tick from reset and
  // never hold it, so the difference to an event's tick is the event's age in clocks.
  slk_tick_t next_tick_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_tick_q <= TICK_W'(1);
    end else begin
      next_tick_q <= next_tick_q + TICK_W'(1);
    end
  end

  // Rebuild the time stamp as now less the age, in two halves. A sync load is made only while
  // nothing is in flight, so now has counted one per clock since every event's sample.
  slk_tick_t              age_q;
  logic      [  HALF_W:0] low_difference;
  logic      [HALF_W-1:0] low_q;
  logic                   borrow_q;
  logic      [HALF_W-1:0] high_q;
  slk_time_t              stamp_ts;

  assign low_difference = {1'b0, now[HALF_W-1:0]} - (HALF_W + 1)'(age_q);

  always_ff @(posedge clk) begin
    age_q <= next_tick_q - event_q[AGE_STAGE].stamp.tick;
    low_q <= low_difference[HALF_W-1:0];
    borrow_q <= low_difference[HALF_W];
    high_q <= now[TIME_W-1:HALF_W];
  end

  assign stamp_ts = {high_q - HALF_W'(borrow_q), low_q};

  // Classify
  slk_event_t  last;
  slk_class_e  class_code;
  slk_record_t record_d;

  always_comb begin
    last = event_q[RATIO_STAGE-1];
    if (ratio_invalid || (last.flags & FLAG_W'(INVALID_MASK)) != '0 || !bank_valid_q5) begin
      class_code = CLASS_INVALID;
    end else if (ratio >= high_q5) begin
      class_code = CLASS_NEUTRON;
    end else if (ratio < low_q5) begin
      class_code = CLASS_GAMMA;
    end else begin
      class_code = CLASS_AMBIGUOUS;
    end

    record_d.stamp.ts = stamp_ts;
    record_d.stamp.frac = last.stamp.frac;
    record_d.channel = channel_q[RATIO_STAGE-1];
    record_d.ratio = ratio;
    record_d.bin = bin_q5;
    record_d.class_code = class_code;
    record_d.bank = bank_q5;
    record_d.flags = last.flags | (FLAG_W'(ratio_invalid) << FLAG_RATIO_INVALID);
    record_d.short_sum = last.short_sum;
    record_d.tail_sum = last.tail_sum;
    record_d.total_sum = last.total_sum;
  end

  // Output register
  always_ff @(posedge clk) begin
    records.payload <= record_d;
  end

  assign records.valid = valid_q[LATENCY-1];
  assign busy = |valid_q;

endmodule
