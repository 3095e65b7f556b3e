// Gain engine registers and APB slave

module slk_gain_registers
  import slk_gain_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               psel,
    input  logic                               penable,
    input  logic                               pwrite,
    input  logic                        [15:0] paddr,
    input  logic                        [31:0] pwdata,
    input  logic                        [ 3:0] pstrb,
    input  logic                        [ 2:0] pprot,
    output logic                        [31:0] prdata,
    output logic                               pready,
    output logic                               pslverr,
    output logic                               irq,
           slk_gain_config_if.registers        settings,
           slk_gain_count_if.registers         count,
           slk_gain_status_if.registers        status
);

  // Word slots, paddr[5:2] inside the global page and inside a channel block
  localparam int unsigned SLOT_W = 4;
  localparam logic [SLOT_W-1:0] SLOT_ID = GAIN_ADDR_ID[5:2];
  localparam logic [SLOT_W-1:0] SLOT_VERSION = GAIN_ADDR_VERSION[5:2];
  localparam logic [SLOT_W-1:0] SLOT_CTRL = GAIN_ADDR_CTRL[5:2];
  localparam logic [SLOT_W-1:0] SLOT_STATUS = GAIN_ADDR_STATUS[5:2];
  localparam logic [SLOT_W-1:0] SLOT_TRACK = GAIN_ADDR_TRACK[5:2];
  localparam logic [SLOT_W-1:0] SLOT_POLARITY = GAIN_ADDR_POLARITY[5:2];
  localparam logic [SLOT_W-1:0] SLOT_CLASS_MASK = GAIN_ADDR_CLASS_MASK[5:2];
  localparam logic [SLOT_W-1:0] SLOT_FLAG_REJECT_MASK = GAIN_ADDR_FLAG_REJECT_MASK[5:2];
  localparam logic [SLOT_W-1:0] SLOT_BATCH_LOG2 = GAIN_ADDR_BATCH_LOG2[5:2];
  localparam logic [SLOT_W-1:0] SLOT_DEADBAND = GAIN_ADDR_DEADBAND[5:2];
  localparam logic [SLOT_W-1:0] SLOT_LOOP_GAIN = GAIN_ADDR_LOOP_GAIN[5:2];
  localparam logic [SLOT_W-1:0] SLOT_LOOP_SHIFT = GAIN_ADDR_LOOP_SHIFT[5:2];
  localparam logic [SLOT_W-1:0] SLOT_MAX_STEP = GAIN_ADDR_MAX_STEP[5:2];
  localparam logic [SLOT_W-1:0] SLOT_SETTLE = GAIN_ADDR_SETTLE[5:2];
  localparam logic [SLOT_W-1:0] SLOT_RUN_LIMIT = GAIN_ADDR_RUN_LIMIT[5:2];
  localparam logic [SLOT_W-1:0] SLOT_TIMEOUT = GAIN_ADDR_TIMEOUT[5:2];
  localparam logic [SLOT_W-1:0] SLOT_PEAK = CHANNEL_PEAK[5:2];
  localparam logic [SLOT_W-1:0] SLOT_HALF_WIDTH = CHANNEL_HALF_WIDTH[5:2];
  localparam logic [SLOT_W-1:0] SLOT_CODE_MIN = CHANNEL_CODE_MIN[5:2];
  localparam logic [SLOT_W-1:0] SLOT_CODE_MAX = CHANNEL_CODE_MAX[5:2];
  localparam logic [SLOT_W-1:0] SLOT_CODE = CHANNEL_CODE[5:2];
  localparam logic [SLOT_W-1:0] SLOT_LAST = CHANNEL_LAST[5:2];
  localparam logic [SLOT_W-1:0] SLOT_COUNT = CHANNEL_COUNT[5:2];
  localparam logic [SLOT_W-1:0] SLOT_STATE = CHANNEL_STATE[5:2];
  localparam logic [SLOT_W-1:0] SLOT_BATCHES = CHANNEL_BATCHES[5:2];

  // Pages of the map, in word addresses
  localparam int unsigned WORD_W = 14;
  localparam logic [9:0] PAGE_GLOBAL = 10'(GAIN_ADDR_ID >> 6);
  localparam logic [8:0] PAGE_COUNTERS = 9'(GAIN_ADDR_COUNTERS >> 7);
  localparam logic [5:0] PAGE_CHANNELS = 6'(GAIN_ADDR_CHANNELS >> 10);
  localparam int unsigned COUNTER_INDEX_W = 4;
  localparam int unsigned COUNTER_WORDS = 2 * GAIN_COUNTER_COUNT;

  // Phase of the access in which pready is driven
  localparam int unsigned PHASE_W = 2;
  localparam logic [PHASE_W-1:0] READY_PHASE = PHASE_W'(GAIN_WAIT_STATES - 1);

  // Sticky bits, STATUS[11:8] and the interrupt mask CTRL[11:8]
  localparam int unsigned STICKY_W = 4;
  localparam int unsigned STICKY_LSB = GAIN_STATUS_LIMIT;
  localparam int unsigned MASK_LSB = GAIN_CTRL_IRQ_LIMIT;

  typedef enum logic [1:0] {
    TARGET_NONE,
    TARGET_GLOBAL,
    TARGET_COUNTER,
    TARGET_CHANNEL
  } target_e;

  // Find what an address reaches
  function automatic target_e word_target(input logic [WORD_W-1:0] word);
    target_e target;
    target = TARGET_NONE;
    if (word[WORD_W-1:4] == PAGE_GLOBAL) begin
      target = TARGET_GLOBAL;
    end else if (word[WORD_W-1:5] == PAGE_COUNTERS && 32'(word[4:0]) < COUNTER_WORDS) begin
      target = TARGET_COUNTER;
    end else if (word[WORD_W-1:8] == PAGE_CHANNELS && word[3:0] <= SLOT_BATCHES) begin
      target = TARGET_CHANNEL;
    end
    return target;
  endfunction

  // Refuse unmapped, misaligned and read-only targets
  function automatic logic access_error(input logic [15:0] address, input logic write);
    target_e target;
    logic [SLOT_W-1:0] slot;
    target = word_target(address[15:2]);
    slot   = address[5:2];
    return address[1:0] != 2'b00 || target == TARGET_NONE
        || (write && (target == TARGET_COUNTER
                      || (target == TARGET_GLOBAL && (slot == SLOT_ID || slot == SLOT_VERSION))
                      || (target == TARGET_CHANNEL && slot > SLOT_CODE)));
  endfunction

  // Merge the enabled bytes of a write
  function automatic logic [31:0] merge_bytes(
      input logic [31:0] old_value, input logic [31:0] new_value, input logic [3:0] strobe);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[lane*8+:8] = strobe[lane] ? new_value[lane*8+:8] : old_value[lane*8+:8];
    end
    return result;
  endfunction

  // Merge the enabled bytes of a code write
  function automatic logic [CODE_W-1:0] merge_code(input logic [CODE_W-1:0] old_value,
                                                   input logic [CODE_W-1:0] new_value,
                                                   input logic [1:0] strobe);
    return {
      strobe[1] ? new_value[15:8] : old_value[15:8], strobe[0] ? new_value[7:0] : old_value[7:0]
    };
  endfunction

  // Ignore the protection bits
  // The slave serves every access alike, so pprot is read nowhere.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_protection;
  assign unused_protection = ^pprot;
  /* verilator lint_on UNUSEDSIGNAL */

  // APB phases
  logic                                                                 access;
  logic                                                                 access_first;
  logic              [           PHASE_W-1:0]                           phase_q;
  logic                                                                 ready_now;
  logic                                                                 pready_q;
  logic                                                                 pslverr_q;
  logic              [                  31:0]                           prdata_q;
  logic                                                                 commit_q;

  // Address decoded in the first access clock
  target_e                                                              target_q;
  logic              [            SLOT_W-1:0]                           slot_q;
  logic              [    GAIN_CHANNEL_W-1:0]                           channel_q;
  logic              [   COUNTER_INDEX_W-1:0]                           counter_q;
  logic                                                                 counter_high_q;
  logic                                                                 write_q;
  logic                                                                 error_q;

  // Addressed channel's state, taken in the first access clock
  logic                                                                 track_bit_q;
  logic              [            CODE_W-1:0]                           code_now_q;
  logic              [            CODE_W-1:0]                           code_min_q;
  logic              [            CODE_W-1:0]                           code_max_q;

  // Write judgement
  logic              [                   1:0]                           judge_strobe;
  logic              [            CODE_W-1:0]                           code_merged;
  logic              [            CODE_W-1:0]                           min_merged;
  logic              [            CODE_W-1:0]                           max_merged;
  logic                                                                 refused;
  logic              [            CODE_W-1:0]                           code_value_q;

  // Writes in the clock with pready
  logic                                                                 global_write;
  logic                                                                 channel_write;
  logic              [                  31:0]                           global_now;
  logic              [                  31:0]                           global_merged;

  // Settings
  logic                                                                 enable_q;
  logic              [          STICKY_W-1:0]                           irq_mask_q;
  logic              [     GAIN_CHANNELS-1:0]                           track_q;
  logic              [     GAIN_CHANNELS-1:0]                           tracking_q;
  logic                                                                 enable_next;
  logic              [     GAIN_CHANNELS-1:0]                           track_next;
  slk_gain_global_t                                                     global_q;
  slk_gain_channel_t [     GAIN_CHANNELS-1:0]                           channel_settings_q;

  // Status
  logic              [          STICKY_W-1:0]                           sticky_q;
  logic              [          STICKY_W-1:0]                           sticky_set;
  logic              [          STICKY_W-1:0]                           sticky_clear;
  logic                                                                 irq_q;

  // Counters
  logic              [GAIN_COUNTER_COUNT-1:0][TIMEOUTS_INCREMENT_W-1:0] increment;
  logic              [                  31:0]                           counter_low;
  logic              [                  31:0]                           counter_high;
  logic                                                                 counter_carry;
  logic              [                  31:0]                           holding_q;
  logic                                                                 holding_carry_q;

  // Read words
  logic              [                  31:0]                           global_word;
  logic              [                  31:0]                           channel_word;
  logic              [                  31:0]                           read_word;

  // Track the access phase
  // A transfer is abandoned when psel or penable falls before it completes.
  assign access = psel && penable;
  assign access_first = access && phase_q == '0 && !pready_q;
  assign ready_now = access && !pready_q && phase_q == READY_PHASE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else if (!access || pready_q) begin
      phase_q <= '0;
    end else if (access_first || phase_q != '0) begin
      phase_q <= phase_q + PHASE_W'(1);
    end
  end

  // Decode in the first access clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target_q <= TARGET_NONE;
      error_q <= 1'b0;
      write_q <= 1'b0;
      slot_q <= '0;
      channel_q <= '0;
      counter_q <= '0;
      counter_high_q <= 1'b0;
    end else if (access_first) begin
      target_q <= word_target(paddr[15:2]);
      error_q <= access_error(paddr, pwrite);
      write_q <= pwrite;
      slot_q <= paddr[5:2];
      channel_q <= paddr[GAIN_CHANNEL_STRIDE_LOG2+:GAIN_CHANNEL_W];
      counter_q <= paddr[6:3];
      counter_high_q <= paddr[2];
    end
  end

  // Take the addressed channel's state for the write judgement
  // Settings and TRACK change only by writes, and a channel's code stands still while its TRACK
  // bit is 0, so these values hold until the access completes.
  always_ff @(posedge clk) begin
    if (access_first) begin
      track_bit_q <= track_q[paddr[GAIN_CHANNEL_STRIDE_LOG2+:GAIN_CHANNEL_W]];
      code_now_q <= status.accumulator[paddr[GAIN_CHANNEL_STRIDE_LOG2+:GAIN_CHANNEL_W]][ACC_W-1-:CODE_W];
      code_min_q <= channel_settings_q[paddr[GAIN_CHANNEL_STRIDE_LOG2+:GAIN_CHANNEL_W]].code_min;
      code_max_q <= channel_settings_q[paddr[GAIN_CHANNEL_STRIDE_LOG2+:GAIN_CHANNEL_W]].code_max;
    end
  end

  // Judge a write in the clock before pready
  // A write with no byte enabled is judged as the same write with every byte enabled.
  assign judge_strobe = (pstrb == '0) ? 2'b11 : pstrb[1:0];
  assign code_merged  = merge_code(code_now_q, pwdata[CODE_W-1:0], judge_strobe);
  assign min_merged   = merge_code(code_min_q, pwdata[CODE_W-1:0], judge_strobe);
  assign max_merged   = merge_code(code_max_q, pwdata[CODE_W-1:0], judge_strobe);

  always_comb begin
    refused = 1'b0;
    if (write_q && target_q == TARGET_GLOBAL) begin
      refused = slot_q >= SLOT_POLARITY && enable_q;
    end else if (write_q && target_q == TARGET_CHANNEL) begin
      case (slot_q)
        SLOT_PEAK, SLOT_HALF_WIDTH: refused = track_bit_q;
        SLOT_CODE_MIN: refused = track_bit_q || min_merged > code_max_q;
        SLOT_CODE_MAX: refused = track_bit_q || code_min_q > max_merged;
        SLOT_CODE: refused = track_bit_q || code_merged < code_min_q || code_merged > code_max_q;
        default: refused = 1'b0;
      endcase
    end
  end

  // Answer the access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
      commit_q  <= 1'b0;
    end else begin
      pready_q  <= ready_now;
      pslverr_q <= ready_now && (error_q || refused);
      commit_q  <= ready_now && write_q && !error_q && !refused && pstrb != '0;
      prdata_q  <= (ready_now && !write_q && !error_q) ? read_word : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_value_q <= CODE_RESET;
    end else if (ready_now) begin
      code_value_q <= code_merged;
    end
  end

  // Gate the outputs during reset
  assign pready = pready_q && rst_n;
  assign pslverr = pslverr_q && rst_n;
  assign prdata = rst_n ? prdata_q : '0;

  // Write the control words
  assign global_write = commit_q && target_q == TARGET_GLOBAL;
  assign channel_write = commit_q && target_q == TARGET_CHANNEL;
  assign enable_next = (global_write && slot_q == SLOT_CTRL && pstrb[0])
      ? pwdata[GAIN_CTRL_ENABLE] : enable_q;
  assign track_next = (global_write && slot_q == SLOT_TRACK) ? GAIN_CHANNELS'(merge_bytes(
      32'(track_q), pwdata, pstrb
  )) : track_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q   <= 1'b0;
      irq_mask_q <= '0;
      track_q    <= '0;
      tracking_q <= '0;
    end else begin
      enable_q   <= enable_next;
      track_q    <= track_next;
      tracking_q <= track_next & {GAIN_CHANNELS{enable_next}};
      if (global_write && slot_q == SLOT_CTRL && pstrb[1]) begin
        irq_mask_q <= pwdata[MASK_LSB+:STICKY_W];
      end
    end
  end

  // Write the global settings
  always_comb begin
    case (slot_q)
      SLOT_POLARITY: global_now = 32'(global_q.polarity);
      SLOT_CLASS_MASK: global_now = 32'(global_q.class_mask);
      SLOT_FLAG_REJECT_MASK: global_now = 32'(global_q.flag_reject_mask);
      SLOT_BATCH_LOG2: global_now = 32'(global_q.batch_log2);
      SLOT_DEADBAND: global_now = 32'(global_q.deadband);
      SLOT_LOOP_GAIN: global_now = 32'(global_q.loop_gain);
      SLOT_LOOP_SHIFT: global_now = 32'(global_q.loop_shift);
      SLOT_MAX_STEP: global_now = 32'(global_q.max_step);
      SLOT_SETTLE: global_now = global_q.settle;
      SLOT_RUN_LIMIT: global_now = 32'(global_q.run_limit);
      SLOT_TIMEOUT: global_now = 32'(global_q.timeout);
      default: global_now = '0;
    endcase
  end

  assign global_merged = merge_bytes(global_now, pwdata, pstrb);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      global_q <= '{
          polarity: 1'b0,
          class_mask: GAIN_RESET_CLASS_MASK,
          flag_reject_mask: GAIN_RESET_FLAG_REJECT_MASK,
          batch_log2: RESET_BATCH_LOG2,
          deadband: RESET_DEADBAND,
          loop_gain: RESET_LOOP_GAIN,
          loop_shift: RESET_LOOP_SHIFT,
          max_step: RESET_MAX_STEP,
          settle: RESET_SETTLE,
          run_limit: RESET_RUN_LIMIT,
          timeout: RESET_TIMEOUT
      };
    end else if (global_write) begin
      case (slot_q)
        SLOT_POLARITY: global_q.polarity <= global_merged[0];
        SLOT_CLASS_MASK: global_q.class_mask <= global_merged[3:0];
        SLOT_FLAG_REJECT_MASK: global_q.flag_reject_mask <= global_merged[GAIN_FLAGS_W-1:0];
        SLOT_BATCH_LOG2: begin
          global_q.batch_log2 <= (32'(global_merged[BATCH_LOG2_W-1:0]) < BATCH_LOG2_MIN)
              ? BATCH_LOG2_W'(BATCH_LOG2_MIN) : global_merged[BATCH_LOG2_W-1:0];
        end
        SLOT_DEADBAND: global_q.deadband <= global_merged[DEADBAND_W-1:0];
        SLOT_LOOP_GAIN: global_q.loop_gain <= global_merged[LOOP_GAIN_W-1:0];
        SLOT_LOOP_SHIFT: global_q.loop_shift <= global_merged[LOOP_SHIFT_W-1:0];
        SLOT_MAX_STEP: global_q.max_step <= global_merged[MAX_STEP_W-1:0];
        SLOT_SETTLE: global_q.settle <= global_merged[SETTLE_W-1:0];
        SLOT_RUN_LIMIT: global_q.run_limit <= global_merged[RUN_LIMIT_W-1:0];
        SLOT_TIMEOUT: global_q.timeout <= global_merged[TIMEOUT_W-1:0];
        default: begin
        end
      endcase
    end
  end

  // Write the channel settings
  // Each channel merges the enabled bytes into its own words, so no channel select is needed.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int channel = 0; channel < GAIN_CHANNELS; channel++) begin
        channel_settings_q[channel] <= '{
            peak: '0,
            half_width: '0,
            code_min: RESET_CODE_MIN,
            code_max: RESET_CODE_MAX
        };
      end
    end else if (channel_write) begin
      for (int channel = 0; channel < GAIN_CHANNELS; channel++) begin
        if (channel_q == GAIN_CHANNEL_W'(channel)) begin
          case (slot_q)
            SLOT_PEAK: begin
              channel_settings_q[channel].peak <=
                  merge_bytes(channel_settings_q[channel].peak, pwdata, pstrb);
            end
            SLOT_HALF_WIDTH: begin
              channel_settings_q[channel].half_width <=
                  merge_bytes(channel_settings_q[channel].half_width, pwdata, pstrb);
            end
            SLOT_CODE_MIN: begin
              channel_settings_q[channel].code_min <=
                  merge_code(channel_settings_q[channel].code_min, pwdata[CODE_W-1:0], pstrb[1:0]);
            end
            SLOT_CODE_MAX: begin
              channel_settings_q[channel].code_max <=
                  merge_code(channel_settings_q[channel].code_max, pwdata[CODE_W-1:0], pstrb[1:0]);
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

  // Drive the settings
  assign settings.enable = enable_q;
  assign settings.tracking = tracking_q;
  assign settings.global_settings = global_q;
  assign settings.channel_settings = channel_settings_q;
  assign settings.code_write = channel_write && slot_q == SLOT_CODE;
  assign settings.code_channel = channel_q;
  assign settings.code_value = code_value_q;

  // Keep the sticky status bits
  // An event wins over a write of one in the same clock.
  assign sticky_set = {count.frame_error, count.timeouts != '0, count.lost_peak, count.limit};
  assign sticky_clear = (global_write && slot_q == SLOT_STATUS && pstrb[1])
      ? pwdata[STICKY_LSB+:STICKY_W] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sticky_q <= '0;
      irq_q <= 1'b0;
    end else begin
      sticky_q <= sticky_set | (sticky_q & ~sticky_clear);
      irq_q <= (sticky_q & irq_mask_q) != '0;
    end
  end

  assign irq = irq_q && rst_n;

  // Gather the counter increments
  always_comb begin
    increment = '0;
    increment[GAIN_COUNT_RECORDS] = TIMEOUTS_INCREMENT_W'(count.record);
    increment[GAIN_COUNT_SELECTED] = TIMEOUTS_INCREMENT_W'(count.selected);
    increment[GAIN_COUNT_SETTLE_SKIPS] = TIMEOUTS_INCREMENT_W'(count.settle_skip);
    increment[GAIN_COUNT_OUT_OF_WINDOW] = TIMEOUTS_INCREMENT_W'(count.out_of_window);
    increment[GAIN_COUNT_WINDOWED] = TIMEOUTS_INCREMENT_W'(count.windowed);
    increment[GAIN_COUNT_BATCHES] = TIMEOUTS_INCREMENT_W'(count.batch);
    increment[GAIN_COUNT_UPDATES] = TIMEOUTS_INCREMENT_W'(count.update);
    increment[GAIN_COUNT_LOST_PEAKS] = TIMEOUTS_INCREMENT_W'(count.lost_peak);
    increment[GAIN_COUNT_TIMEOUTS] = count.timeouts;
    increment[GAIN_COUNT_FRAME_ERRORS] = TIMEOUTS_INCREMENT_W'(count.frame_error);
  end

  slk_gain_counters u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .increment(increment),
      .read_index(counter_q),
      .read_low(counter_low),
      .read_high(counter_high),
      .read_carry(counter_carry)
  );

  // Hold the high word of the counter read last
  // The carry in flight is added in the clock after the low read, well before any high read.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holding_q <= '0;
      holding_carry_q <= 1'b0;
    end else if (ready_now && !write_q && !error_q && target_q == TARGET_COUNTER
                 && !counter_high_q) begin
      holding_q <= counter_high;
      holding_carry_q <= counter_carry;
    end else begin
      holding_q <= holding_q + 32'(holding_carry_q);
      holding_carry_q <= 1'b0;
    end
  end

  // Read the global words
  always_comb begin
    global_word = global_now;
    case (slot_q)
      SLOT_ID: global_word = GAIN_ID;
      SLOT_VERSION: global_word = GAIN_VERSION;
      SLOT_CTRL: begin
        global_word = '0;
        global_word[GAIN_CTRL_ENABLE] = enable_q;
        global_word[MASK_LSB+:STICKY_W] = irq_mask_q;
      end
      SLOT_STATUS: begin
        global_word = '0;
        global_word[GAIN_STATUS_ENABLED] = enable_q;
        global_word[STICKY_LSB+:STICKY_W] = sticky_q;
      end
      SLOT_TRACK: global_word = 32'(track_q);
      default: begin
      end
    endcase
  end

  // Read the addressed channel's words
  always_comb begin
    case (slot_q)
      SLOT_PEAK: channel_word = channel_settings_q[channel_q].peak;
      SLOT_HALF_WIDTH: channel_word = channel_settings_q[channel_q].half_width;
      SLOT_CODE_MIN: channel_word = 32'(channel_settings_q[channel_q].code_min);
      SLOT_CODE_MAX: channel_word = 32'(channel_settings_q[channel_q].code_max);
      SLOT_CODE: begin
        channel_word = 32'({
          status.accumulator[channel_q][CODE_FRAC_W-1:0],
          status.accumulator[channel_q][ACC_W-1-:CODE_W]
        });
      end
      SLOT_LAST: channel_word = status.last[channel_q];
      SLOT_COUNT: channel_word = status.counts[channel_q];
      SLOT_STATE:
      channel_word = slk_gain_state_word(status.state[channel_q], status.at_limit[channel_q]);
      SLOT_BATCHES: channel_word = status.batches[channel_q];
      default: channel_word = '0;
    endcase
  end

  // Pick the word of the access
  always_comb begin
    case (target_q)
      TARGET_GLOBAL: read_word = global_word;
      TARGET_COUNTER: read_word = counter_high_q ? holding_q : counter_low;
      TARGET_CHANNEL: read_word = channel_word;
      default: read_word = '0;
    endcase
  end

endmodule
