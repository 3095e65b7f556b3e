// Salakot-PSD shared definitions

package slk_pkg;

  // Block size
  localparam int unsigned NUM_CHANNELS_MAX = 16;
  localparam int unsigned CHANNEL_W = 4;

  // Samples and time
  localparam int unsigned SAMPLE_W = 14;
  localparam int unsigned SAMPLE_MAX = (1 << SAMPLE_W) - 1;
  localparam int unsigned TIME_W = 64;
  localparam int unsigned TS_W = 48;
  localparam int unsigned TS_EXT_W = TIME_W - TS_W;
  localparam int unsigned FRAC_W = 6;
  localparam int unsigned TICK_W = 16;

  // Baseline and noise, unsigned Q14.10
  localparam int unsigned BASE_FRAC_W = 10;
  localparam int unsigned BASE_W = SAMPLE_W + BASE_FRAC_W;
  localparam int unsigned NOISE_SHIFT = 8;
  localparam int unsigned IN_WINDOW_RUN = 16;
  localparam int unsigned RESEED_FACTOR_LOG2 = 4;
  localparam int unsigned SETTLE_W = 18;
  localparam int unsigned EXCURSION_W = 22;

  // Stuck-bit window
  localparam int unsigned STUCK_WINDOW_LOG2 = 16;

  // Delay line of prefix words
  localparam int unsigned PREFIX_W = 23;
  localparam int unsigned BAD_COUNT_W = 9;
  localparam int unsigned DL_WORD_W = PREFIX_W + BAD_COUNT_W;
  localparam int unsigned DL_DEPTH = 512;
  localparam int unsigned DL_ADDR_W = 9;
  localparam int unsigned WARMUP_CLOCKS = DL_DEPTH;

  // Gates
  localparam int unsigned PRE_MAX = 32;
  localparam int unsigned PRE_W = 6;
  localparam int unsigned GATE_MAX = 256;
  localparam int unsigned GATE_W = 9;
  localparam int unsigned TAIL_OFFSET_W = 8;
  localparam int unsigned TAIL_WINDOW_W = 12;

  // Integrals, 24-bit two's complement Q2
  localparam int unsigned SUM_W = 24;
  localparam int unsigned SUM_FRAC_W = 2;

  // Trigger and timing
  localparam int unsigned RISE_W = 4;
  localparam int unsigned CFD_DELAY_W = 4;
  localparam int unsigned CFD_FRACTION_W = 8;
  localparam int unsigned MIN_WIDTH_W = 4;
  localparam int unsigned HOLDOFF_W = 10;
  localparam int unsigned HOLDOFF_MIN = 16;
  localparam int unsigned CROSSING_SEARCH = 16;
  localparam int unsigned CFD_W = 24;
  localparam int unsigned FRACTION_TABLE_DEPTH = 64;

  // Pile-up detector
  localparam int unsigned SMOOTH_W = 4;
  localparam int unsigned SMOOTH_MAX = 8;
  localparam int unsigned PU_K_W = 8;
  localparam int unsigned HYSTERESIS_W = 16;
  localparam int unsigned HYSTERESIS_LAG = 16;
  localparam int unsigned MARK_SPAN_MAX = 15;

  // Alignment inside a channel, in clocks
  localparam int unsigned L_BASE = 8;
  localparam int unsigned L_BUSY = 4;
  localparam int unsigned PU_QUIET_RUN = 16;

  // Latency constants, in clocks
  localparam int unsigned L_DEC = 16;
  localparam int unsigned L_LOOK = 32;
  localparam int unsigned L_REL = 416;

  // Queues
  localparam int unsigned OPEN_DEPTH = 8;
  localparam int unsigned RECORD_DEPTH = 8;

  // Ratio, energy bin and class
  localparam int unsigned RATIO_W = 16;
  localparam int unsigned RECIP_INDEX_W = 10;
  localparam int unsigned RECIP_W = 18;
  localparam int unsigned BIN_W = 5;
  localparam int unsigned BIN_BASE_W = 5;
  localparam int unsigned THRESHOLD_ADDR_W = CHANNEL_W + BIN_W;

  typedef enum logic [1:0] {
    CLASS_GAMMA     = 2'd0,
    CLASS_NEUTRON   = 2'd1,
    CLASS_AMBIGUOUS = 2'd2,
    CLASS_INVALID   = 2'd3
  } slk_class_e;

  // Quality flag positions
  localparam int unsigned FLAG_W = 16;
  localparam int unsigned FLAG_PILEUP = 0;
  localparam int unsigned FLAG_SECOND_TRIGGER = 1;
  localparam int unsigned FLAG_RIDING = 2;
  localparam int unsigned FLAG_BAD_SAMPLE = 3;
  localparam int unsigned FLAG_BASELINE_UNSETTLED = 4;
  localparam int unsigned FLAG_SAT_SHORT = 5;
  localparam int unsigned FLAG_SAT_TAIL = 6;
  localparam int unsigned FLAG_SAT_TOTAL = 7;
  localparam int unsigned FLAG_RATIO_INVALID = 8;
  localparam int unsigned FLAG_CHANNEL_FAULT = 9;
  localparam int unsigned FLAG_AFTER_LOSS = 10;

  // Record layout, two 128-bit beats
  localparam int unsigned BEAT_W = 128;
  localparam int unsigned RECORD_W = 2 * BEAT_W;

  localparam int unsigned REC_TS_LSB = 0;
  localparam int unsigned REC_FRAC_LSB = 48;
  localparam int unsigned REC_CHANNEL_LSB = 56;
  localparam int unsigned REC_RATIO_LSB = 64;
  localparam int unsigned REC_BIN_LSB = 80;
  localparam int unsigned REC_CLASS_LSB = 85;
  localparam int unsigned REC_BANK_BIT = 87;
  localparam int unsigned REC_FLAGS_LSB = 88;
  localparam int unsigned REC_TS_EXT_LSB = 112;
  localparam int unsigned REC_SHORT_LSB = 128;
  localparam int unsigned REC_TAIL_LSB = 160;
  localparam int unsigned REC_TOTAL_LSB = 192;

  typedef logic [TIME_W-1:0] slk_time_t;
  typedef logic [TICK_W-1:0] slk_tick_t;
  typedef logic signed [SUM_W-1:0] slk_sum_t;

  // Merger key: time stamp with fraction, channel breaks ties
  typedef struct packed {
    logic [TIME_W-1:0] ts;
    logic [FRAC_W-1:0] frac;
  } slk_stamp_t;

  // Stamp inside a channel: tick of the time-stamp sample with fraction
  typedef struct packed {
    slk_tick_t         tick;
    logic [FRAC_W-1:0] frac;
  } slk_tick_stamp_t;

  // Per-channel configuration, shadow and active copies
  typedef struct packed {
    logic                      polarity;
    logic [SAMPLE_W-1:0]       threshold;
    logic [RISE_W-1:0]         rise;
    logic [CFD_DELAY_W-1:0]    cfd_delay;
    logic [CFD_FRACTION_W-1:0] cfd_fraction;
    logic [MIN_WIDTH_W-1:0]    min_width;
    logic [HOLDOFF_W-1:0]      holdoff;
    logic [PRE_W-1:0]          pre;
    logic [GATE_W-1:0]         short_len;
    logic [TAIL_OFFSET_W-1:0]  tail_start;
    logic [GATE_W-1:0]         long_len;
    logic [3:0]                baseline_shift;
    logic [SAMPLE_W-1:0]       baseline_window;
    logic [15:0]               excursion_time;
    logic [SMOOTH_W-1:0]       pu_smooth;
    logic [PU_K_W-1:0]         pu_k;
    logic [TAIL_WINDOW_W-1:0]  tail_window;
  } slk_chan_cfg_t;

  // Event from a channel to the event processor
  typedef struct packed {
    slk_tick_stamp_t     stamp;
    slk_sum_t            short_sum;
    slk_sum_t            tail_sum;
    slk_sum_t            total_sum;
    logic [FLAG_W-1:0]   flags;
  } slk_event_t;

  // Record from the event processor to the merger
  typedef struct packed {
    slk_stamp_t              stamp;
    logic [CHANNEL_W-1:0]    channel;
    logic [RATIO_W-1:0]      ratio;
    logic [BIN_W-1:0]        bin;
    slk_class_e              class_code;
    logic                    bank;
    logic [FLAG_W-1:0]       flags;
    slk_sum_t                short_sum;
    slk_sum_t                tail_sum;
    slk_sum_t                total_sum;
  } slk_record_t;

  // Per-channel counter strobes, one clock each
  typedef struct packed {
    logic enabled;
    logic dead;
    logic trigger;
    logic rejected;
    logic lost;
    logic over_range;
    logic missing;
  } slk_chan_strobe_t;

  // Per-channel live status
  typedef struct packed {
    logic [BASE_W-1:0]   baseline;
    logic [BASE_W-1:0]   noise;
    logic [SAMPLE_W-1:0] stuck_low;
    logic [SAMPLE_W-1:0] stuck_high;
    logic                excursion;
    logic                warmup;
    logic                settled;
    logic                idle;
  } slk_chan_status_t;

  // Pack a record into its two beats
  function automatic logic [RECORD_W-1:0] slk_pack_record(input slk_record_t record);
    logic [RECORD_W-1:0] bits;
    bits = '0;
    bits[REC_TS_LSB+:TS_W] = record.stamp.ts[TS_W-1:0];
    bits[REC_FRAC_LSB+:FRAC_W] = record.stamp.frac;
    bits[REC_CHANNEL_LSB+:CHANNEL_W] = record.channel;
    bits[REC_RATIO_LSB+:RATIO_W] = record.ratio;
    bits[REC_BIN_LSB+:BIN_W] = record.bin;
    bits[REC_CLASS_LSB+:2] = record.class_code;
    bits[REC_BANK_BIT] = record.bank;
    bits[REC_FLAGS_LSB+:FLAG_W] = record.flags;
    bits[REC_TS_EXT_LSB+:TS_EXT_W] = record.stamp.ts[TIME_W-1:TS_W];
    bits[REC_SHORT_LSB+:32] = {{(32 - SUM_W) {record.short_sum[SUM_W-1]}}, record.short_sum};
    bits[REC_TAIL_LSB+:32] = {{(32 - SUM_W) {record.tail_sum[SUM_W-1]}}, record.tail_sum};
    bits[REC_TOTAL_LSB+:32] = {{(32 - SUM_W) {record.total_sum[SUM_W-1]}}, record.total_sum};
    return bits;
  endfunction

  // Merger key of a packed record
  function automatic slk_stamp_t slk_record_stamp(input logic [RECORD_W-1:0] bits);
    slk_stamp_t stamp;
    stamp.ts = {bits[REC_TS_EXT_LSB+:TS_EXT_W], bits[REC_TS_LSB+:TS_W]};
    stamp.frac = bits[REC_FRAC_LSB+:FRAC_W];
    return stamp;
  endfunction

  // Serial-number order of time stamps modulo 2^TIME_W
  function automatic logic slk_time_before(input slk_time_t a, input slk_time_t b);
    slk_time_t difference;
    difference = a - b;
    return difference[TIME_W-1];
  endfunction

endpackage
