// Register file, counters and APB slave

module slk_registers
  import slk_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = NUM_CHANNELS_MAX
) (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,
    slk_channel_ctrl_if.registers ctrl[NUM_CHANNELS],
    slk_table_if.host threshold_table,
    output logic [FRACTION_TABLE_DEPTH*FRAC_W-1:0] fraction_table,
    output logic sync_arm,
    output logic [TS_W-1:0] sync_value,
    input slk_time_t now,
    input logic sync_armed,
    input logic sync_loaded,
    input logic sync_missed,
    input logic idle,
    output logic run,
    input logic drop_valid,
    input logic [CHANNEL_W-1:0] drop_channel,
    input logic sent_valid,
    input logic [CHANNEL_W-1:0] sent_channel,
    input slk_class_e sent_class,
    input logic sent_pileup
);

  // Refuse a block size the map cannot hold
  if (NUM_CHANNELS < 1 || NUM_CHANNELS > NUM_CHANNELS_MAX) begin : gen_bad_channels
    $fatal(1, "slk_registers: NUM_CHANNELS must be 1 to 16");
  end

  // Word address, paddr[15:2]
  localparam int unsigned WORD_W = 14;
  localparam int unsigned OFFSET_W = 6;
  localparam int unsigned TABLE_INDEX_W = THRESHOLD_ADDR_W;
  localparam int unsigned TABLE_WORDS = NUM_CHANNELS * (1 << BIN_W);

  // Global words
  localparam int unsigned WORD_ID = 0;
  localparam int unsigned WORD_VERSION = 1;
  localparam int unsigned WORD_CONTROL = 2;
  localparam int unsigned WORD_ENABLE = 3;
  localparam int unsigned WORD_APPLY = 4;
  localparam int unsigned WORD_COMMAND = 5;
  localparam int unsigned WORD_STATUS = 6;
  localparam int unsigned WORD_BIN_BASE = 7;
  localparam int unsigned WORD_SYNC_VALUE_LO = 8;
  localparam int unsigned WORD_SYNC_VALUE_HI = 9;
  localparam int unsigned WORD_SNAP_NOW_LO = 10;
  localparam int unsigned WORD_SNAP_NOW_HI = 11;
  localparam int unsigned GLOBAL_WORDS = 12;

  // Channel window words
  localparam int unsigned CH_SHADOW_FIRST = 0;
  localparam int unsigned CH_ACTIVE_FIRST = 16;
  localparam int unsigned CONFIG_WORDS = 9;
  localparam int unsigned CH_BASELINE = 32;
  localparam int unsigned CH_NOISE = 33;
  localparam int unsigned CH_STUCK = 34;
  localparam int unsigned CH_STATUS = 35;
  localparam int unsigned CH_COUNTER_FIRST = 40;
  localparam int unsigned EVENT_COUNTERS = 11;
  localparam int unsigned COUNTER_WORDS = EVENT_COUNTERS + 4;
  localparam int unsigned COUNTER_INDEX_W = 4;
  localparam int unsigned CONFIG_INDEX_W = 4;

  // Event counter order, as in the map
  localparam int unsigned COUNT_TRIGGERS = 0;
  localparam int unsigned COUNT_REJECTED = 1;
  localparam int unsigned COUNT_LOST = 2;
  localparam int unsigned COUNT_DROPPED = 3;
  localparam int unsigned COUNT_GAMMA = 4;
  localparam int unsigned COUNT_NEUTRON = 5;
  localparam int unsigned COUNT_AMBIGUOUS = 6;
  localparam int unsigned COUNT_INVALID = 7;
  localparam int unsigned COUNT_PILEUP_FLAGGED = 8;
  localparam int unsigned COUNT_OVER_RANGE = 9;
  localparam int unsigned COUNT_MISSING = 10;

  // Fixed values
  localparam logic [31:0] BLOCK_ID = 32'h534C_4B50;
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd0;
  localparam logic [BIN_BASE_W-1:0] BIN_BASE_RESET = BIN_BASE_W'(8);
  localparam logic [BIN_BASE_W-1:0] BIN_BASE_MAX = BIN_BASE_W'(22);

  // Command and status bits
  localparam int unsigned COMMAND_W = 4;
  localparam int unsigned COMMAND_SNAPSHOT = 0;
  localparam int unsigned COMMAND_SNAPSHOT_CLEAR = 1;
  localparam int unsigned COMMAND_SWAP = 2;
  localparam int unsigned COMMAND_SYNC_ARM = 3;
  localparam int unsigned STATUS_ACTIVE_BANK = 0;
  localparam int unsigned STATUS_BANK_VALID = 1;
  localparam int unsigned STATUS_SYNC_ARMED = 2;
  localparam int unsigned STATUS_SYNC_MISSED = 3;
  localparam int unsigned STATUS_SYNC_LOADED = 4;
  localparam int unsigned STATUS_IDLE = 5;

  typedef enum logic [2:0] {
    REGION_NONE,
    REGION_GLOBAL,
    REGION_FRACTION,
    REGION_THRESHOLD,
    REGION_CHANNEL
  } region_e;

  // Find the region of a word address
  function automatic region_e word_region(input logic [WORD_W-1:0] word);
    region_e found;
    found = REGION_NONE;
    if (word[13:10] == 4'h0) begin
      if (word[9]) begin
        if (32'(word[TABLE_INDEX_W-1:0]) < TABLE_WORDS) begin
          found = REGION_THRESHOLD;
        end
      end else if (word[9:6] == 4'h1) begin
        found = REGION_FRACTION;
      end else if (word[9:4] == 6'h00 && word[3:0] < 4'(GLOBAL_WORDS)) begin
        found = REGION_GLOBAL;
      end
    end else if (word[13:10] == 4'h1 && 32'(word[9:6]) < NUM_CHANNELS) begin
      found = REGION_CHANNEL;
    end
    return found;
  endfunction

  // Check a channel window offset
  function automatic logic offset_mapped(input logic [OFFSET_W-1:0] window_offset);
    return window_offset < OFFSET_W'(CH_SHADOW_FIRST + CONFIG_WORDS)
        || (window_offset >= OFFSET_W'(CH_ACTIVE_FIRST)
            && window_offset < OFFSET_W'(CH_ACTIVE_FIRST + CONFIG_WORDS))
        || (window_offset >= OFFSET_W'(CH_BASELINE) && window_offset <= OFFSET_W'(CH_STATUS))
        || (window_offset >= OFFSET_W'(CH_COUNTER_FIRST)
            && window_offset < OFFSET_W'(CH_COUNTER_FIRST + COUNTER_WORDS));
  endfunction

  function automatic logic offset_writable(input logic [OFFSET_W-1:0] window_offset);
    return window_offset < OFFSET_W'(CH_SHADOW_FIRST + CONFIG_WORDS) || window_offset == OFFSET_W'(CH_STUCK);
  endfunction

  function automatic logic global_writable(input logic [3:0] index);
    return index >= 4'(WORD_CONTROL) && index <= 4'(WORD_SYNC_VALUE_HI);
  endfunction

  // Decide whether an access ends with PSLVERR
  function automatic logic access_error(input logic [15:0] address, input logic write,
                                        input logic [3:0] strobe);
    logic error;
    logic [WORD_W-1:0] word;
    word  = address[15:2];
    error = 1'b0;
    case (word_region(
        word
    ))
      REGION_GLOBAL: error = write && !global_writable(word[3:0]);
      REGION_FRACTION: error = 1'b0;
      REGION_THRESHOLD: error = write && strobe != 4'hF;
      REGION_CHANNEL: error = !offset_mapped(word[5:0]) || (write && !offset_writable(word[5:0]));
      default: error = 1'b1;
    endcase
    return error || address[1:0] != 2'b00;
  endfunction

  // Ignore the protection bits
  // The slave serves every access alike, so pprot is read nowhere.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_protection;
  assign unused_protection = ^pprot;
  /* verilator lint_on UNUSEDSIGNAL */

  // APB phases
  logic access;
  logic access_first;
  logic access_second_q;
  logic pready_q;
  logic pslverr_q;
  logic [31:0] prdata_q;
  logic [WORD_W-1:0] address_q;
  logic write_q;
  logic error_q;
  logic read_load;
  logic write_commit;

  // Decoded address
  region_e region;
  logic [OFFSET_W-1:0] offset;
  logic [CHANNEL_W-1:0] channel_index;
  logic [31:0] byte_mask;

  // Global state
  logic run_q;
  logic [NUM_CHANNELS-1:0] enable_q;
  logic [NUM_CHANNELS-1:0] apply_pending_q;
  logic [NUM_CHANNELS-1:0] apply_set;
  logic [NUM_CHANNELS-1:0] apply_copy;
  logic [NUM_CHANNELS-1:0] applied_q;
  logic [NUM_CHANNELS-1:0] channel_idle;
  logic [COMMAND_W-1:0] command_q;
  logic sync_missed_q;
  logic sync_loaded_q;
  logic status_sync_missed;
  logic status_sync_loaded;
  logic [BIN_BASE_W-1:0] bin_base_q;
  logic [TS_W-1:0] sync_value_q;
  slk_time_t snap_now_q;
  logic [FRACTION_TABLE_DEPTH-1:0][FRAC_W-1:0] fraction_q;
  logic snapshot;
  logic snapshot_clear;
  logic threshold_read;
  logic threshold_write;

  // Merger reports, registered once
  logic drop_valid_q;
  logic [CHANNEL_W-1:0] drop_channel_q;
  logic sent_valid_q;
  logic [CHANNEL_W-1:0] sent_channel_q;
  slk_class_e sent_class_q;
  logic sent_pileup_q;

  // Read words
  logic [31:0] global_word;
  logic [31:0] read_word;
  logic [NUM_CHANNELS-1:0][31:0] config_word;
  logic [NUM_CHANNELS-1:0][31:0] status_word;
  logic [NUM_CHANNELS-1:0][31:0] counter_word;
  logic [NUM_CHANNELS-1:0] channel_write;
  logic [NUM_CHANNELS-1:0] channel_read;

  // Track the access phase
  // A transfer is abandoned when psel or penable falls before it completes.
  assign access = psel && penable;
  assign access_first = access && !access_second_q && !pready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_second_q <= 1'b0;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= '0;
    end else begin
      access_second_q <= access_first;
      pready_q <= read_load;
      pslverr_q <= read_load && error_q;
      prdata_q <= (read_load && !error_q) ? read_word : '0;
    end
  end

  assign read_load = access && access_second_q;

  // Decode in the first access clock
  always_ff @(posedge clk) begin
    if (access_first) begin
      address_q <= paddr[15:2];
      write_q   <= pwrite;
      error_q   <= access_error(paddr, pwrite, pstrb);
    end
  end

  assign write_commit = pready_q && write_q && !pslverr_q;

  // Gate the outputs during reset
  assign pready = pready_q && rst_n;
  assign pslverr = pslverr_q && rst_n;
  assign prdata = rst_n ? prdata_q : '0;

  assign region = word_region(address_q);
  assign offset = address_q[OFFSET_W-1:0];
  assign channel_index = address_q[9:6];
  assign byte_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  // Register the command strobes for the completing clock
  // pwdata is stable through the access phase, so the strobes are taken from it a clock early.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_q <= '0;
    end else if (read_load && write_q && !error_q && region == REGION_GLOBAL
                 && address_q[3:0] == 4'(WORD_COMMAND) && pstrb[0]) begin
      command_q <= pwdata[COMMAND_W-1:0];
    end else begin
      command_q <= '0;
    end
  end

  assign snapshot = command_q[COMMAND_SNAPSHOT] || command_q[COMMAND_SNAPSHOT_CLEAR];
  assign snapshot_clear = command_q[COMMAND_SNAPSHOT_CLEAR];
  assign sync_arm = command_q[COMMAND_SYNC_ARM];

  // Write the global registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      enable_q <= '0;
      bin_base_q <= BIN_BASE_RESET;
      sync_value_q <= '0;
    end else if (write_commit && region == REGION_GLOBAL) begin
      case (address_q[3:0])
        4'(WORD_CONTROL): begin
          if (pstrb[0]) begin
            run_q <= pwdata[0];
          end
        end
        4'(WORD_ENABLE): begin
          enable_q <= (enable_q & ~byte_mask[NUM_CHANNELS-1:0])
              | (pwdata[NUM_CHANNELS-1:0] & byte_mask[NUM_CHANNELS-1:0]);
        end
        4'(WORD_BIN_BASE): begin
          if (pstrb[0]) begin
            bin_base_q <= (pwdata[BIN_BASE_W-1:0] > BIN_BASE_MAX) ? BIN_BASE_MAX
                                                                 : pwdata[BIN_BASE_W-1:0];
          end
        end
        4'(WORD_SYNC_VALUE_LO): begin
          sync_value_q[31:0] <= (sync_value_q[31:0] & ~byte_mask) | (pwdata & byte_mask);
        end
        4'(WORD_SYNC_VALUE_HI): begin
          sync_value_q[TS_W-1:32] <= (sync_value_q[TS_W-1:32] & ~byte_mask[TS_W-33:0])
              | (pwdata[TS_W-33:0] & byte_mask[TS_W-33:0]);
        end
        default: begin
        end
      endcase
    end
  end

  assign run = run_q;
  assign sync_value = sync_value_q;

  // Keep the sync results until cleared
  // A new strobe wins over a clear in the same clock.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sync_missed_q <= 1'b0;
      sync_loaded_q <= 1'b0;
    end else begin
      if (sync_missed) begin
        sync_missed_q <= 1'b1;
      end else if (write_commit && region == REGION_GLOBAL
                   && address_q[3:0] == 4'(WORD_STATUS) && pstrb[0]
                   && pwdata[STATUS_SYNC_MISSED]) begin
        sync_missed_q <= 1'b0;
      end
      if (sync_loaded) begin
        sync_loaded_q <= 1'b1;
      end else if (write_commit && region == REGION_GLOBAL
                   && address_q[3:0] == 4'(WORD_STATUS) && pstrb[0]
                   && pwdata[STATUS_SYNC_LOADED]) begin
        sync_loaded_q <= 1'b0;
      end
    end
  end

  // Show each result in its strobe clock
  // The sticky bits trail the strobes by a clock, so STATUS also takes the strobe itself to
  // show the result in the clock in which SYNC_ARMED clears.
  assign status_sync_missed = sync_missed_q || sync_missed;
  assign status_sync_loaded = sync_loaded_q || sync_loaded;

  // Request and copy configurations
  // An APPLY written in the copy clock is served by that copy.
  assign apply_set = (write_commit && region == REGION_GLOBAL
                      && address_q[3:0] == 4'(WORD_APPLY))
      ? pwdata[NUM_CHANNELS-1:0] & byte_mask[NUM_CHANNELS-1:0] : '0;
  assign apply_copy = apply_pending_q & channel_idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_pending_q <= '0;
      applied_q <= '0;
    end else begin
      apply_pending_q <= (apply_pending_q & ~apply_copy) | (apply_set & ~apply_pending_q);
      applied_q <= apply_copy;
    end
  end

  // Hold the fraction-correction table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < FRACTION_TABLE_DEPTH; index++) begin
        fraction_q[index] <= FRAC_W'(index);
      end
    end else if (write_commit && region == REGION_FRACTION && pstrb[0]) begin
      fraction_q[address_q[FRAC_W-1:0]] <= pwdata[FRAC_W-1:0];
    end
  end

  assign fraction_table = fraction_q;

  // Snapshot the time base
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_now_q <= '0;
    end else if (snapshot) begin
      snap_now_q <= now;
    end
  end

  // Reach the inactive threshold bank
  // Reads go out in the first access clock so that the data returns inside the wait states.
  assign threshold_read = access_first && !pwrite && word_region(
      paddr[15:2]
  ) == REGION_THRESHOLD && paddr[1:0] == 2'b00;
  assign threshold_write = write_commit && region == REGION_THRESHOLD;
  assign threshold_table.request = threshold_read || threshold_write;
  assign threshold_table.write = threshold_write;
  assign threshold_table.address = threshold_write ? address_q[TABLE_INDEX_W-1:0]
                                                   : paddr[TABLE_INDEX_W+1:2];
  assign threshold_table.write_data = pwdata;
  assign threshold_table.swap = command_q[COMMAND_SWAP];
  assign threshold_table.bin_base = bin_base_q;

  // Register the merger reports before counting
  // Counting a record one clock after its send or drop keeps m_axis_tready out of the counter adds.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_valid_q <= 1'b0;
      sent_valid_q <= 1'b0;
    end else begin
      drop_valid_q <= drop_valid;
      sent_valid_q <= sent_valid;
    end
  end

  always_ff @(posedge clk) begin
    drop_channel_q <= drop_channel;
    sent_channel_q <= sent_channel;
    sent_class_q   <= sent_class;
    sent_pileup_q  <= sent_pileup;
  end

  // Serve each channel
  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_channel
    logic [EVENT_COUNTERS-1:0] event_increment;
    logic sent_here;

    assign channel_write[channel] = write_commit && region == REGION_CHANNEL
        && channel_index == CHANNEL_W'(channel);
    assign channel_read[channel] = region == REGION_CHANNEL && channel_index == CHANNEL_W'(channel);

    slk_channel_registers #(
        .INDEX_W(CONFIG_INDEX_W)
    ) u_config (
        .clk(clk),
        .rst_n(rst_n),
        .write_enable(channel_write[channel] && offset < OFFSET_W'(CONFIG_WORDS)),
        .write_index(offset[CONFIG_INDEX_W-1:0]),
        .write_data(pwdata),
        .write_strobe(pstrb),
        .copy(apply_copy[channel]),
        .read_shadow(channel_read[channel] && offset < OFFSET_W'(CH_SHADOW_FIRST + CONFIG_WORDS)),
        .read_active(channel_read[channel] && offset >= OFFSET_W'(CH_ACTIVE_FIRST)
                     && offset < OFFSET_W'(CH_ACTIVE_FIRST + CONFIG_WORDS)),
        .read_index(offset[CONFIG_INDEX_W-1:0]),
        .read_data(config_word[channel]),
        .config_active(ctrl[channel].config_active)
    );

    // Drive the channel controls
    assign ctrl[channel].enable = enable_q[channel];
    assign ctrl[channel].run = run_q;
    assign ctrl[channel].apply_pending = apply_pending_q[channel];
    assign ctrl[channel].applied = applied_q[channel];
    assign channel_idle[channel] = ctrl[channel].idle;

    // Clear the stuck bits written as 1
    assign ctrl[channel].stuck_clear_low = (channel_write[channel] && offset == OFFSET_W'(CH_STUCK))
        ? pwdata[SAMPLE_W-1:0] & byte_mask[SAMPLE_W-1:0] : '0;
    assign ctrl[channel].stuck_clear_high = (channel_write[channel] && offset == OFFSET_W'(CH_STUCK))
        ? pwdata[16+SAMPLE_W-1:16] & byte_mask[16+SAMPLE_W-1:16] : '0;

    // Read the live status
    always_comb begin
      status_word[channel] = '0;
      if (channel_read[channel]) begin
        case (offset)
          OFFSET_W'(CH_BASELINE): status_word[channel] = 32'(ctrl[channel].status.baseline);
          OFFSET_W'(CH_NOISE): status_word[channel] = 32'(ctrl[channel].status.noise);
          OFFSET_W'(CH_STUCK): begin
            status_word[channel][SAMPLE_W-1:0] = ctrl[channel].status.stuck_low;
            status_word[channel][16+SAMPLE_W-1:16] = ctrl[channel].status.stuck_high;
          end
          OFFSET_W'(CH_STATUS): begin
            status_word[channel][0] = ctrl[channel].status.excursion;
            status_word[channel][1] = ctrl[channel].status.warmup;
            status_word[channel][2] = ctrl[channel].status.settled;
            status_word[channel][3] = ctrl[channel].status.idle;
          end
          default: status_word[channel] = '0;
        endcase
      end
    end

    // Gather the counter increments
    assign sent_here = sent_valid_q && sent_channel_q == CHANNEL_W'(channel);
    assign event_increment[COUNT_TRIGGERS] = ctrl[channel].strobe.trigger;
    assign event_increment[COUNT_REJECTED] = ctrl[channel].strobe.rejected;
    assign event_increment[COUNT_LOST] = ctrl[channel].strobe.lost;
    assign event_increment[COUNT_DROPPED] = drop_valid_q && drop_channel_q == CHANNEL_W'(channel);
    assign event_increment[COUNT_GAMMA] = sent_here && sent_class_q == CLASS_GAMMA;
    assign event_increment[COUNT_NEUTRON] = sent_here && sent_class_q == CLASS_NEUTRON;
    assign event_increment[COUNT_AMBIGUOUS] = sent_here && sent_class_q == CLASS_AMBIGUOUS;
    assign event_increment[COUNT_INVALID] = sent_here && sent_class_q == CLASS_INVALID;
    assign event_increment[COUNT_PILEUP_FLAGGED] = sent_here && sent_pileup_q;
    assign event_increment[COUNT_OVER_RANGE] = ctrl[channel].strobe.over_range;
    assign event_increment[COUNT_MISSING] = ctrl[channel].strobe.missing;

    slk_counters #(
        .EVENT_COUNTERS(EVENT_COUNTERS),
        .INDEX_W(COUNTER_INDEX_W)
    ) u_counters (
        .clk(clk),
        .rst_n(rst_n),
        .event_increment(event_increment),
        .live_increment(ctrl[channel].strobe.enabled && !ctrl[channel].strobe.dead),
        .dead_increment(ctrl[channel].strobe.enabled && ctrl[channel].strobe.dead),
        .snapshot(snapshot),
        .clear(snapshot_clear),
        .read_select(channel_read[channel] && offset >= OFFSET_W'(CH_COUNTER_FIRST)
                     && offset < OFFSET_W'(CH_COUNTER_FIRST + COUNTER_WORDS)),
        .read_index(COUNTER_INDEX_W'(offset - OFFSET_W'(CH_COUNTER_FIRST))),
        .read_data(counter_word[channel])
    );
  end

  // Read the global registers
  always_comb begin
    global_word = '0;
    case (region)
      REGION_GLOBAL: begin
        case (address_q[3:0])
          4'(WORD_ID): global_word = BLOCK_ID;
          4'(WORD_VERSION): global_word = {8'h00, 8'(NUM_CHANNELS), VERSION_MAJOR, VERSION_MINOR};
          4'(WORD_CONTROL): global_word = 32'(run_q);
          4'(WORD_ENABLE): global_word = 32'(enable_q);
          4'(WORD_APPLY): global_word = 32'(apply_pending_q);
          4'(WORD_STATUS): begin
            global_word[STATUS_ACTIVE_BANK] = threshold_table.active_bank;
            global_word[STATUS_BANK_VALID] = threshold_table.bank_valid;
            global_word[STATUS_SYNC_ARMED] = sync_armed;
            global_word[STATUS_SYNC_MISSED] = status_sync_missed;
            global_word[STATUS_SYNC_LOADED] = status_sync_loaded;
            global_word[STATUS_IDLE] = idle;
          end
          4'(WORD_BIN_BASE): global_word = 32'(bin_base_q);
          4'(WORD_SYNC_VALUE_LO): global_word = sync_value_q[31:0];
          4'(WORD_SYNC_VALUE_HI): global_word = 32'(sync_value_q[TS_W-1:32]);
          4'(WORD_SNAP_NOW_LO): global_word = snap_now_q[31:0];
          4'(WORD_SNAP_NOW_HI): global_word = snap_now_q[TIME_W-1:32];
          default: global_word = '0;
        endcase
      end
      REGION_FRACTION: global_word = 32'(fraction_q[address_q[FRAC_W-1:0]]);
      REGION_THRESHOLD: global_word = threshold_table.read_data;
      default: global_word = '0;
    endcase
  end

  // Combine the channel words
  always_comb begin
    read_word = global_word;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      read_word = read_word | config_word[channel] | status_word[channel] | counter_word[channel];
    end
  end

endmodule
