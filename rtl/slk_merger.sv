// Event merger

module slk_merger
  import slk_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = NUM_CHANNELS_MAX,
    parameter int unsigned DEPTH = RECORD_DEPTH,
    parameter int unsigned TIME_WIDTH = TIME_W,
    parameter int unsigned L_RELEASE = L_REL
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic              [TIME_WIDTH-1:0] now,
           slk_record_if.sink                  record_in,
    output logic                               m_axis_tvalid,
    input  logic                               m_axis_tready,
    output logic              [    BEAT_W-1:0] m_axis_tdata,
    output logic                               m_axis_tlast,
    output logic                               drop_valid,
    output logic              [ CHANNEL_W-1:0] drop_channel,
    output logic                               sent_valid,
    output logic              [ CHANNEL_W-1:0] sent_channel,
    output slk_class_e                         sent_class,
    output logic                               sent_pileup,
    output logic                               empty
);

  localparam int unsigned CHANNEL_INDEX_W = $clog2(NUM_CHANNELS);
  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned ADDRESS_W = CHANNEL_INDEX_W + SLOT_W;
  localparam int unsigned RAM_DEPTH = NUM_CHANNELS * DEPTH;
  localparam int unsigned GROUP_SIZE = 4;
  localparam int unsigned GROUP_INDEX_W = 2;
  localparam int unsigned NUM_GROUPS = NUM_CHANNELS / GROUP_SIZE;
  localparam int unsigned GROUP_SELECT_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_COUNT_W = 2;

  // Refuse shapes the addressing cannot hold
  if (NUM_CHANNELS < GROUP_SIZE || NUM_CHANNELS > NUM_CHANNELS_MAX
      || (1 << CHANNEL_INDEX_W) != NUM_CHANNELS) begin : gen_bad_channels
    $fatal(1, "slk_merger: NUM_CHANNELS must be 4, 8 or 16");
  end
  if (DEPTH < 2 || (1 << SLOT_W) != DEPTH) begin : gen_bad_depth
    $fatal(1, "slk_merger: DEPTH must be a power of two from 2");
  end
  if (TIME_WIDTH > TIME_W || L_RELEASE == 0 || $clog2(
          L_RELEASE + 1
      ) > TIME_WIDTH - 2) begin : gen_bad_time
    $fatal(1, "slk_merger: TIME_WIDTH or L_RELEASE out of range");
  end

  // Queue state
  logic        [   NUM_CHANNELS-1:0][      COUNT_W-1:0] count_q;
  logic        [   NUM_CHANNELS-1:0][       SLOT_W-1:0] read_slot_q;
  logic        [   NUM_CHANNELS-1:0][       SLOT_W-1:0] write_slot_q;
  logic        [   NUM_CHANNELS-1:0]                    loss_q;
  logic        [   NUM_CHANNELS-1:0][   TIME_WIDTH-1:0] head_ts_q;
  logic        [   NUM_CHANNELS-1:0][       FRAC_W-1:0] head_frac_q;
  logic        [   NUM_CHANNELS-1:0][   TIME_WIDTH-1:0] next_ts_q;
  logic        [   NUM_CHANNELS-1:0][       FRAC_W-1:0] next_frac_q;

  // Arrival
  logic        [CHANNEL_INDEX_W-1:0]                    arrival_channel;
  logic        [     TIME_WIDTH-1:0]                    arrival_ts;
  logic        [         FRAC_W-1:0]                    arrival_frac;
  logic                                                 arrival_full;
  logic                                                 accept;
  logic                                                 drop;
  slk_record_t                                          arrival_record;
  logic        [   NUM_CHANNELS-1:0]                    arrive_here;

  // Release and selection
  logic        [     TIME_WIDTH-1:0]                    now_q;
  logic        [     TIME_WIDTH-1:0]                    release_q;
  logic        [   NUM_CHANNELS-1:0]                    eligible_d;
  logic        [   NUM_CHANNELS-1:0]                    eligible_q;
  logic        [     NUM_GROUPS-1:0]                    group_found;
  logic        [     NUM_GROUPS-1:0][GROUP_INDEX_W-1:0] group_index;
  logic        [     NUM_GROUPS-1:0]                    group_found_q;
  logic        [     NUM_GROUPS-1:0][GROUP_INDEX_W-1:0] group_index_q;
  logic        [     NUM_GROUPS-1:0][   TIME_WIDTH-1:0] group_ts_q;
  logic        [     NUM_GROUPS-1:0][       FRAC_W-1:0] group_frac_q;
  logic                                                 final_found;
  logic        [ GROUP_SELECT_W-1:0]                    final_group;
  logic        [CHANNEL_INDEX_W-1:0]                    pick_channel_d;
  logic                                                 pick_valid_q;
  logic        [CHANNEL_INDEX_W-1:0]                    pick_channel_q;

  // Pop and RAM
  logic                                                 out_space;
  logic                                                 pop;
  logic        [   NUM_CHANNELS-1:0]                    pop_here;
  logic                                                 refill_pending_q;
  logic        [      ADDRESS_W-1:0]                    refill_address_q;
  logic                                                 refill_return_q;
  logic        [CHANNEL_INDEX_W-1:0]                    refill_channel_q;
  logic                                                 out_read_q;
  logic                                                 ram_read_enable;
  logic        [      ADDRESS_W-1:0]                    ram_read_address;
  logic        [       RECORD_W-1:0]                    ram_read_data;
  logic        [      ADDRESS_W-1:0]                    ram_write_address;
  logic        [       RECORD_W-1:0]                    ram_write_data;
  slk_stamp_t                                           ram_stamp;

  // Output stage
  logic        [      OUT_DEPTH-1:0][     RECORD_W-1:0] out_record_q;
  logic                                                 out_head_q;
  logic        [    OUT_COUNT_W-1:0]                    out_count_q;
  logic                                                 beat_q;
  logic                                                 out_tail;
  logic                                                 beat_done;
  logic                                                 record_done;
  logic        [       RECORD_W-1:0]                    current_record;

  // Sign of a time difference in serial arithmetic
  function automatic logic negative(input logic [TIME_WIDTH-1:0] difference);
    return difference[TIME_WIDTH-1];
  endfunction

  // Decode the arrival
  always_comb begin
    arrival_channel = record_in.payload.channel[CHANNEL_INDEX_W-1:0];
    arrival_ts = record_in.payload.stamp.ts[TIME_WIDTH-1:0];
    arrival_frac = record_in.payload.stamp.frac;
    arrival_full = count_q[arrival_channel] == COUNT_W'(DEPTH);
    accept = record_in.valid && !arrival_full;
    drop = record_in.valid && arrival_full;
    arrival_record = record_in.payload;
    arrival_record.flags[FLAG_AFTER_LOSS] = record_in.payload.flags[FLAG_AFTER_LOSS]
        || loss_q[arrival_channel];
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      arrive_here[channel] = accept && arrival_channel == CHANNEL_INDEX_W'(channel);
    end
  end

  // Remember a loss until the next accepted record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loss_q <= '0;
    end else if (record_in.valid) begin
      loss_q[arrival_channel] <= arrival_full;
    end
  end

  // Report drops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_valid   <= 1'b0;
      drop_channel <= '0;
    end else begin
      drop_valid   <= drop;
      drop_channel <= record_in.payload.channel;
    end
  end

  // Track queue occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q      <= '0;
      read_slot_q  <= '0;
      write_slot_q <= '0;
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (arrive_here[channel] && !pop_here[channel]) begin
          count_q[channel] <= count_q[channel] + COUNT_W'(1);
        end else if (!arrive_here[channel] && pop_here[channel]) begin
          count_q[channel] <= count_q[channel] - COUNT_W'(1);
        end
        if (arrive_here[channel]) begin
          write_slot_q[channel] <= write_slot_q[channel] + SLOT_W'(1);
        end
        if (pop_here[channel]) begin
          read_slot_q[channel] <= read_slot_q[channel] + SLOT_W'(1);
        end
      end
    end
  end

  // Keep the first two keys of every queue
  always_ff @(posedge clk) begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (pop_here[channel]) begin
        head_ts_q[channel]   <= next_ts_q[channel];
        head_frac_q[channel] <= next_frac_q[channel];
        if (arrive_here[channel] && count_q[channel] == COUNT_W'(1)) begin
          head_ts_q[channel]   <= arrival_ts;
          head_frac_q[channel] <= arrival_frac;
        end
        if (arrive_here[channel] && count_q[channel] == COUNT_W'(2)) begin
          next_ts_q[channel]   <= arrival_ts;
          next_frac_q[channel] <= arrival_frac;
        end
      end else if (arrive_here[channel]) begin
        if (count_q[channel] == COUNT_W'(0)) begin
          head_ts_q[channel]   <= arrival_ts;
          head_frac_q[channel] <= arrival_frac;
        end
        if (count_q[channel] == COUNT_W'(1)) begin
          next_ts_q[channel]   <= arrival_ts;
          next_frac_q[channel] <= arrival_frac;
        end
      end
      if (refill_return_q && refill_channel_q == CHANNEL_INDEX_W'(channel)) begin
        next_ts_q[channel]   <= ram_stamp.ts[TIME_WIDTH-1:0];
        next_frac_q[channel] <= ram_stamp.frac;
      end
    end
  end

  // Sample the time base for the release test
  // Subtract in two halves, the upper one taking the borrow from a compare of the lower one.
  localparam logic [TIME_WIDTH-1:0] RELEASE_AGE = TIME_WIDTH'(L_RELEASE);

  always_ff @(posedge clk) begin
    now_q <= now;
    release_q <= {
      now[TIME_WIDTH-1:TIME_WIDTH/2] - RELEASE_AGE[TIME_WIDTH-1:TIME_WIDTH/2]
          - (TIME_WIDTH / 2)'(now[TIME_WIDTH/2-1:0] < RELEASE_AGE[TIME_WIDTH/2-1:0]),
      now[TIME_WIDTH/2-1:0] - RELEASE_AGE[TIME_WIDTH/2-1:0]
    };
  end

  // Release heads that are old enough and not too old
  // A pop tests the second key in place of the head. Leaving the new head out
  // for a clock instead would let a larger key through ahead of it.
  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (pop_here[channel]) begin
        eligible_d[channel] = count_q[channel] > COUNT_W'(1) &&
            !negative(release_q - next_ts_q[channel]) && !negative(now_q - next_ts_q[channel]);
      end else begin
        eligible_d[channel] = count_q[channel] != COUNT_W'(0) &&
            !negative(release_q - head_ts_q[channel]) && !negative(now_q - head_ts_q[channel]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eligible_q <= '0;
    end else begin
      eligible_q <= eligible_d;
    end
  end

  // Pick the smallest key within each group
  for (genvar group = 0; group < NUM_GROUPS; group++) begin : gen_group
    slk_merger_min #(
        .N(GROUP_SIZE),
        .TIME_WIDTH(TIME_WIDTH)
    ) u_group_min (
        .eligible(eligible_q[group*GROUP_SIZE+:GROUP_SIZE]),
        .ts(head_ts_q[group*GROUP_SIZE+:GROUP_SIZE]),
        .frac(head_frac_q[group*GROUP_SIZE+:GROUP_SIZE]),
        .found(group_found[group]),
        .index(group_index[group])
    );
  end

  // Hold the group winners, dropping any result a pop has made stale
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_found_q <= '0;
    end else begin
      group_found_q <= pop ? '0 : group_found;
    end
  end

  always_ff @(posedge clk) begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      group_index_q[group] <= group_index[group];
      group_ts_q[group]    <= head_ts_q[group*GROUP_SIZE+int'(group_index[group])];
      group_frac_q[group]  <= head_frac_q[group*GROUP_SIZE+int'(group_index[group])];
    end
  end

  // Pick the smallest key among the groups
  slk_merger_min #(
      .N(NUM_GROUPS),
      .TIME_WIDTH(TIME_WIDTH)
  ) u_final_min (
      .eligible(group_found_q),
      .ts(group_ts_q),
      .frac(group_frac_q),
      .found(final_found),
      .index(final_group)
  );

  if (NUM_GROUPS > 1) begin : gen_final_group
    always_comb begin
      pick_channel_d = {final_group, group_index_q[final_group]};
    end
  end else begin : gen_single_group
    always_comb begin
      pick_channel_d = group_index_q[0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q   <= 1'b0;
      pick_channel_q <= '0;
    end else begin
      pick_valid_q   <= final_found && !pop;
      pick_channel_q <= pick_channel_d;
    end
  end

  // Pop the pick when the output stage has room
  always_comb begin
    out_space = out_count_q == OUT_COUNT_W'(0) || (out_count_q == OUT_COUNT_W'(1) && !out_read_q);
    pop = pick_valid_q && out_space;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      pop_here[channel] = pop && pick_channel_q == CHANNEL_INDEX_W'(channel);
    end
  end

  // Fetch the third key after a pop, one clock behind the record read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_pending_q <= 1'b0;
      refill_return_q  <= 1'b0;
      out_read_q       <= 1'b0;
    end else begin
      refill_pending_q <= pop && count_q[pick_channel_q] > COUNT_W'(2);
      refill_return_q  <= refill_pending_q;
      out_read_q       <= pop;
    end
  end

  always_ff @(posedge clk) begin
    refill_address_q <= {pick_channel_q, read_slot_q[pick_channel_q] + SLOT_W'(2)};
    refill_channel_q <= refill_address_q[ADDRESS_W-1-:CHANNEL_INDEX_W];
  end

  // Record store
  always_comb begin
    ram_read_enable = pop || refill_pending_q;
    ram_read_address = pop ? {pick_channel_q, read_slot_q[pick_channel_q]} : refill_address_q;
    ram_write_address = {arrival_channel, write_slot_q[arrival_channel]};
    ram_write_data = slk_pack_record(arrival_record);
    ram_stamp = slk_record_stamp(ram_read_data);
  end

  slk_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RECORD_W)
  ) u_store (
      .clk(clk),
      .read_enable(ram_read_enable),
      .read_address(ram_read_address),
      .read_data(ram_read_data),
      .write_enable(accept),
      .write_address(ram_write_address),
      .write_data(ram_write_data)
  );

  // Output stage of two records
  // TVALID is gated by the reset so that it stays low in the reset clocks
  // before the synchronous reset has cleared the stage.
  always_comb begin
    out_tail = out_head_q ^ (out_count_q == OUT_COUNT_W'(1));
    current_record = out_record_q[out_head_q];
    m_axis_tvalid = rst_n && out_count_q != OUT_COUNT_W'(0);
    m_axis_tdata = beat_q ? current_record[BEAT_W+:BEAT_W] : current_record[0+:BEAT_W];
    m_axis_tlast = beat_q;
    beat_done = m_axis_tvalid && m_axis_tready;
    record_done = beat_done && beat_q;
  end

  always_ff @(posedge clk) begin
    if (out_read_q) begin
      out_record_q[out_tail] <= ram_read_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_head_q  <= 1'b0;
      out_count_q <= '0;
      beat_q      <= 1'b0;
    end else begin
      if (out_read_q && !record_done) begin
        out_count_q <= out_count_q + OUT_COUNT_W'(1);
      end else if (!out_read_q && record_done) begin
        out_count_q <= out_count_q - OUT_COUNT_W'(1);
      end
      if (record_done) begin
        out_head_q <= !out_head_q;
      end
      if (beat_done) begin
        beat_q <= !beat_q;
      end
    end
  end

  // Sent report and status
  always_comb begin
    sent_valid = record_done;
    sent_channel = current_record[REC_CHANNEL_LSB+:CHANNEL_W];
    sent_class = slk_class_e'(current_record[REC_CLASS_LSB+:2]);
    sent_pileup = current_record[REC_FLAGS_LSB+FLAG_PILEUP]
        || current_record[REC_FLAGS_LSB+FLAG_SECOND_TRIGGER]
        || current_record[REC_FLAGS_LSB+FLAG_RIDING];
    empty = count_q == '0 && out_count_q == OUT_COUNT_W'(0) && !out_read_q;
  end

endmodule
