// Gain-stabilization engine shared definitions

package slk_gain_pkg;

  // Channels
  localparam int unsigned GAIN_CHANNELS = 16;
  localparam int unsigned GAIN_CHANNEL_W = 4;

  // Record fields used, record bit positions
  localparam int unsigned GAIN_CHANNEL_LSB = 56;
  localparam int unsigned GAIN_CLASS_LSB = 85;
  localparam int unsigned GAIN_CLASS_W = 2;
  localparam int unsigned GAIN_FLAGS_LSB = 88;
  localparam int unsigned GAIN_FLAGS_W = 16;
  localparam int unsigned GAIN_TOTAL_LSB = 192;

  // Energy and window bounds
  localparam int unsigned ENERGY_W = 32;
  localparam int unsigned HALF_WIDTH_W = 32;
  localparam int unsigned BOUND_W = ENERGY_W + 2;

  // Gain codes and their accumulators, 16 integer and 8 fraction bits
  localparam int unsigned CODE_W = 16;
  localparam int unsigned CODE_FRAC_W = 8;
  localparam int unsigned ACC_W = CODE_W + CODE_FRAC_W;
  localparam logic [CODE_W-1:0] CODE_RESET = 16'h8000;

  // Batches and imbalance
  localparam int unsigned BATCH_LOG2_W = 4;
  localparam int unsigned BATCH_LOG2_MIN = 4;
  localparam int unsigned BATCH_LOG2_MAX = 15;
  localparam int unsigned SIDE_COUNT_W = BATCH_LOG2_MAX + 1;
  localparam int unsigned IMBALANCE_W = SIDE_COUNT_W + 1;
  localparam int unsigned DEADBAND_W = 16;

  // Loop step
  localparam int unsigned LOOP_GAIN_W = 8;
  localparam int unsigned LOOP_SHIFT_W = 4;
  localparam int unsigned PRODUCT_W = SIDE_COUNT_W + LOOP_GAIN_W;
  localparam int unsigned MAX_STEP_W = 24;

  // Settle, run guard and batch timer
  localparam int unsigned SETTLE_W = 32;
  localparam int unsigned RUN_LIMIT_W = 8;
  localparam int unsigned TIMEOUT_W = 16;
  localparam int unsigned TICK_LOG2 = 16;

  // Counters
  localparam int unsigned GAIN_COUNTER_W = 64;
  localparam int unsigned CHANNEL_BATCHES_W = 32;
  localparam int unsigned TIMEOUTS_INCREMENT_W = GAIN_CHANNEL_W + 1;

  // Fixed timing, in clocks from a record's clock (the clock of its second beat)
  localparam int unsigned L_HIT = 3;
  localparam int unsigned L_TRACK = 5;
  localparam int unsigned L_COUNT = 6;
  localparam int unsigned L_UPDATE = 12;
  localparam int unsigned GAIN_WAIT_STATES = 2;

  // Side of a selected record
  typedef enum logic [1:0] {
    SIDE_OUT   = 2'd0,
    SIDE_LEFT  = 2'd1,
    SIDE_RIGHT = 2'd2
  } slk_gain_side_e;

  // Register offsets
  localparam logic [15:0] GAIN_ADDR_ID = 16'h0000;
  localparam logic [15:0] GAIN_ADDR_VERSION = 16'h0004;
  localparam logic [15:0] GAIN_ADDR_CTRL = 16'h0008;
  localparam logic [15:0] GAIN_ADDR_STATUS = 16'h000C;
  localparam logic [15:0] GAIN_ADDR_TRACK = 16'h0010;
  localparam logic [15:0] GAIN_ADDR_POLARITY = 16'h0014;
  localparam logic [15:0] GAIN_ADDR_CLASS_MASK = 16'h0018;
  localparam logic [15:0] GAIN_ADDR_FLAG_REJECT_MASK = 16'h001C;
  localparam logic [15:0] GAIN_ADDR_BATCH_LOG2 = 16'h0020;
  localparam logic [15:0] GAIN_ADDR_DEADBAND = 16'h0024;
  localparam logic [15:0] GAIN_ADDR_LOOP_GAIN = 16'h0028;
  localparam logic [15:0] GAIN_ADDR_LOOP_SHIFT = 16'h002C;
  localparam logic [15:0] GAIN_ADDR_MAX_STEP = 16'h0030;
  localparam logic [15:0] GAIN_ADDR_SETTLE = 16'h0034;
  localparam logic [15:0] GAIN_ADDR_RUN_LIMIT = 16'h0038;
  localparam logic [15:0] GAIN_ADDR_TIMEOUT = 16'h003C;
  localparam logic [15:0] GAIN_ADDR_COUNTERS = 16'h0080;
  localparam logic [15:0] GAIN_ADDR_CHANNELS = 16'h0400;
  localparam int unsigned GAIN_CHANNEL_STRIDE_LOG2 = 6;

  // Word offsets inside a channel's block
  localparam logic [5:0] CHANNEL_PEAK = 6'h00;
  localparam logic [5:0] CHANNEL_HALF_WIDTH = 6'h04;
  localparam logic [5:0] CHANNEL_CODE_MIN = 6'h08;
  localparam logic [5:0] CHANNEL_CODE_MAX = 6'h0C;
  localparam logic [5:0] CHANNEL_CODE = 6'h10;
  localparam logic [5:0] CHANNEL_LAST = 6'h14;
  localparam logic [5:0] CHANNEL_COUNT = 6'h18;
  localparam logic [5:0] CHANNEL_STATE = 6'h1C;
  localparam logic [5:0] CHANNEL_BATCHES = 6'h20;

  localparam logic [31:0] GAIN_ID = 32'h534C_4B47;
  localparam logic [31:0] GAIN_VERSION = 32'h0000_0100;

  // Counter order from GAIN_ADDR_COUNTERS, two words each
  typedef enum logic [3:0] {
    GAIN_COUNT_RECORDS       = 4'd0,
    GAIN_COUNT_SELECTED      = 4'd1,
    GAIN_COUNT_SETTLE_SKIPS  = 4'd2,
    GAIN_COUNT_OUT_OF_WINDOW = 4'd3,
    GAIN_COUNT_WINDOWED      = 4'd4,
    GAIN_COUNT_BATCHES       = 4'd5,
    GAIN_COUNT_UPDATES       = 4'd6,
    GAIN_COUNT_LOST_PEAKS    = 4'd7,
    GAIN_COUNT_TIMEOUTS      = 4'd8,
    GAIN_COUNT_FRAME_ERRORS  = 4'd9
  } slk_gain_counter_e;

  localparam int unsigned GAIN_COUNTER_COUNT = 10;

  // CTRL fields
  localparam int unsigned GAIN_CTRL_ENABLE = 0;
  localparam int unsigned GAIN_CTRL_IRQ_LIMIT = 8;
  localparam int unsigned GAIN_CTRL_IRQ_LOST = 9;
  localparam int unsigned GAIN_CTRL_IRQ_TIMEOUT = 10;
  localparam int unsigned GAIN_CTRL_IRQ_FRAME_ERROR = 11;

  // STATUS fields
  localparam int unsigned GAIN_STATUS_ENABLED = 0;
  localparam int unsigned GAIN_STATUS_LIMIT = 8;
  localparam int unsigned GAIN_STATUS_LOST = 9;
  localparam int unsigned GAIN_STATUS_TIMEOUT = 10;
  localparam int unsigned GAIN_STATUS_FRAME_ERROR = 11;

  // Channel STATE fields
  localparam int unsigned STATE_TRACKING = 0;
  localparam int unsigned STATE_SETTLING = 1;
  localparam int unsigned STATE_LOCKED = 2;
  localparam int unsigned STATE_AT_LIMIT = 3;
  localparam int unsigned STATE_NO_PEAK = 4;
  localparam int unsigned STATE_GUARD = 5;
  localparam int unsigned STATE_RUN_SIGN = 6;
  localparam int unsigned STATE_RUN_LSB = 8;
  localparam int unsigned STATE_TICKS_LSB = 16;

  // Reset values of the settings
  localparam logic [3:0] GAIN_RESET_CLASS_MASK = 4'h7;
  localparam logic [15:0] GAIN_RESET_FLAG_REJECT_MASK = 16'h02F9;
  localparam logic [BATCH_LOG2_W-1:0] RESET_BATCH_LOG2 = 4'd10;
  localparam logic [DEADBAND_W-1:0] RESET_DEADBAND = 16'd0;
  localparam logic [LOOP_GAIN_W-1:0] RESET_LOOP_GAIN = 8'd64;
  localparam logic [LOOP_SHIFT_W-1:0] RESET_LOOP_SHIFT = 4'd8;
  localparam logic [MAX_STEP_W-1:0] RESET_MAX_STEP = 24'h000800;
  localparam logic [SETTLE_W-1:0] RESET_SETTLE = 32'd4096;
  localparam logic [RUN_LIMIT_W-1:0] RESET_RUN_LIMIT = 8'd16;
  localparam logic [TIMEOUT_W-1:0] RESET_TIMEOUT = 16'd0;
  localparam logic [CODE_W-1:0] RESET_CODE_MIN = 16'h0000;
  localparam logic [CODE_W-1:0] RESET_CODE_MAX = 16'hFFFF;

  typedef logic [ACC_W-1:0] slk_gain_acc_t;
  typedef logic signed [IMBALANCE_W-1:0] slk_gain_imbalance_t;

  // Global settings, written only while the engine is disabled
  typedef struct packed {
    logic                     polarity;
    logic [3:0]               class_mask;
    logic [GAIN_FLAGS_W-1:0]  flag_reject_mask;
    logic [BATCH_LOG2_W-1:0]  batch_log2;
    logic [DEADBAND_W-1:0]    deadband;
    logic [LOOP_GAIN_W-1:0]   loop_gain;
    logic [LOOP_SHIFT_W-1:0]  loop_shift;
    logic [MAX_STEP_W-1:0]    max_step;
    logic [SETTLE_W-1:0]      settle;
    logic [RUN_LIMIT_W-1:0]   run_limit;
    logic [TIMEOUT_W-1:0]     timeout;
  } slk_gain_global_t;

  // Channel settings, written only while the channel's TRACK bit is 0
  typedef struct packed {
    logic signed [ENERGY_W-1:0] peak;
    logic [HALF_WIDTH_W-1:0]    half_width;
    logic [CODE_W-1:0]          code_min;
    logic [CODE_W-1:0]          code_max;
  } slk_gain_channel_t;

  // Channel state kept by the tracker
  typedef struct packed {
    logic [TIMEOUT_W-1:0]   ticks;
    logic [RUN_LIMIT_W-1:0] run;
    logic                   run_sign;
    logic                   guard;
    logic                   no_peak;
    logic                   locked;
    logic                   settling;
    logic                   tracking;
  } slk_gain_track_state_t;

  // Left and right counts of one batch
  typedef struct packed {
    logic [SIDE_COUNT_W-1:0] right;
    logic [SIDE_COUNT_W-1:0] left;
  } slk_gain_counts_t;

  // Assemble a channel's STATE word
  function automatic logic [31:0] slk_gain_state_word(input slk_gain_track_state_t state,
                                                      input logic at_limit);
    logic [31:0] word;
    word = '0;
    word[STATE_TRACKING] = state.tracking;
    word[STATE_SETTLING] = state.settling;
    word[STATE_LOCKED] = state.locked;
    word[STATE_AT_LIMIT] = at_limit;
    word[STATE_NO_PEAK] = state.no_peak;
    word[STATE_GUARD] = state.guard;
    word[STATE_RUN_SIGN] = state.run_sign;
    word[STATE_RUN_LSB+:RUN_LIMIT_W] = state.run;
    word[STATE_TICKS_LSB+:TIMEOUT_W] = state.ticks;
    return word;
  endfunction

endpackage
