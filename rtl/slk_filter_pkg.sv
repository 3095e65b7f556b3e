// Cross-talk and veto filter shared definitions

package slk_filter_pkg;

  // Channels
  localparam int unsigned FILTER_CHANNELS = 16;
  localparam int unsigned FILTER_CHANNEL_W = 4;

  // Record and beat widths
  localparam int unsigned FILTER_BEAT_W = slk_pkg::BEAT_W;
  localparam int unsigned FILTER_RECORD_W = slk_pkg::RECORD_W;

  // Time key {TIMESTAMP_EXT, TIMESTAMP, FRACTION} in 1/64 sample
  localparam int unsigned KEY_W = slk_pkg::TS_EXT_W + slk_pkg::TS_W + slk_pkg::FRAC_W;
  localparam int unsigned WINDOW_W = 32;
  localparam int unsigned DEADLINE_W = KEY_W + 1;

  // Halves of the split adds and compares, low half first
  localparam int unsigned KEY_LOW_W = 35;
  localparam int unsigned KEY_HIGH_W = KEY_W - KEY_LOW_W;
  localparam int unsigned DEADLINE_HIGH_W = DEADLINE_W - KEY_LOW_W;

  // Record fields read, record bit positions
  localparam int unsigned FILTER_CLASS_W = 2;
  localparam int unsigned FILTER_FLAGS_W = slk_pkg::FLAG_W;
  localparam int unsigned FILTER_CLASSES = 4;

  // Flags set by the filter, FLAGS bit positions
  localparam int unsigned FLAG_CROSSTALK = 11;
  localparam int unsigned FLAG_VETOED = 12;

  // Pipeline, in clocks from a record's arrival clock (the clock of its second beat)
  localparam int unsigned L_JUDGE = 4;
  localparam int unsigned L_FILTER = 6;
  localparam int unsigned L_COUNT = 6;
  localparam int unsigned FILTER_WAIT_STATES = 2;

  // Output FIFO of whole records
  localparam int unsigned FILTER_FIFO_DEPTH = 8;
  localparam int unsigned FILTER_FIFO_COUNT_W = $clog2(FILTER_FIFO_DEPTH + 1);

  // Counters
  localparam int unsigned FILTER_COUNTER_W = 64;
  localparam int unsigned FILTER_CHANNEL_COUNT_W = 32;

  // Rule actions
  typedef enum logic [1:0] {
    ACTION_OFF  = 2'd0,
    ACTION_TAG  = 2'd1,
    ACTION_DROP = 2'd2
  } slk_filter_action_e;

  // Register offsets
  localparam logic [15:0] FILTER_ADDR_ID = 16'h0000;
  localparam logic [15:0] FILTER_ADDR_VERSION = 16'h0004;
  localparam logic [15:0] FILTER_ADDR_CTRL = 16'h0008;
  localparam logic [15:0] FILTER_ADDR_STATUS = 16'h000C;
  localparam logic [15:0] FILTER_ADDR_XT_ACTION = 16'h0010;
  localparam logic [15:0] FILTER_ADDR_VETO_ACTION = 16'h0014;
  localparam logic [15:0] FILTER_ADDR_XT_WINDOW = 16'h0018;
  localparam logic [15:0] FILTER_ADDR_VETO_WINDOW = 16'h001C;
  localparam logic [15:0] FILTER_ADDR_XT_SOURCE_CLASS = 16'h0020;
  localparam logic [15:0] FILTER_ADDR_XT_TARGET_CLASS = 16'h0024;
  localparam logic [15:0] FILTER_ADDR_SOURCE_FLAG_REJECT = 16'h0028;
  localparam logic [15:0] FILTER_ADDR_VETO_FLAG_REJECT = 16'h002C;
  localparam logic [15:0] FILTER_ADDR_VETO_CHANNELS = 16'h0030;
  localparam logic [15:0] FILTER_ADDR_COUNTERS = 16'h0080;
  localparam logic [15:0] FILTER_ADDR_NEIGHBORS = 16'h0100;
  localparam logic [15:0] FILTER_ADDR_CHANNEL_CROSSTALK = 16'h0200;
  localparam logic [15:0] FILTER_ADDR_CHANNEL_VETOED = 16'h0280;

  localparam logic [31:0] FILTER_ID = 32'h534C_4B46;
  localparam logic [31:0] FILTER_VERSION = 32'h0000_0100;

  // Counter order from FILTER_ADDR_COUNTERS, two words each
  typedef enum logic [2:0] {
    FILTER_COUNT_RECORDS_IN   = 3'd0,
    FILTER_COUNT_RECORDS_OUT  = 3'd1,
    FILTER_COUNT_DROPPED      = 3'd2,
    FILTER_COUNT_CROSSTALK    = 3'd3,
    FILTER_COUNT_VETOED       = 3'd4,
    FILTER_COUNT_ORDER_ERRORS = 3'd5,
    FILTER_COUNT_FRAME_ERRORS = 3'd6
  } slk_filter_counter_e;

  localparam int unsigned FILTER_COUNTER_COUNT = 7;

  // CTRL fields
  localparam int unsigned FILTER_CTRL_ENABLE = 0;
  localparam int unsigned FILTER_CTRL_IRQ_ORDER_ERROR = 8;
  localparam int unsigned FILTER_CTRL_IRQ_FRAME_ERROR = 9;

  // STATUS fields
  localparam int unsigned FILTER_STATUS_IDLE = 0;
  localparam int unsigned FILTER_STATUS_ORDER_ERROR = 8;
  localparam int unsigned FILTER_STATUS_FRAME_ERROR = 9;

  // Reset values of the settings
  localparam logic [1:0] FILTER_RESET_XT_ACTION = ACTION_TAG;
  localparam logic [1:0] FILTER_RESET_VETO_ACTION = ACTION_TAG;
  localparam logic [WINDOW_W-1:0] FILTER_RESET_XT_WINDOW = 32'd960;
  localparam logic [WINDOW_W-1:0] FILTER_RESET_VETO_WINDOW = 32'd38400;
  localparam logic [FILTER_CLASSES-1:0] FILTER_RESET_XT_SOURCE_CLASS = 4'h2;
  localparam logic [FILTER_CLASSES-1:0] FILTER_RESET_XT_TARGET_CLASS = 4'h2;
  localparam logic [FILTER_FLAGS_W-1:0] FILTER_RESET_SOURCE_FLAG_REJECT = 16'h02E9;
  localparam logic [FILTER_FLAGS_W-1:0] FILTER_RESET_VETO_FLAG_REJECT = 16'h0200;
  localparam logic [FILTER_CHANNELS-1:0] FILTER_RESET_VETO_CHANNELS = 16'h0000;
  localparam logic [FILTER_CHANNELS-1:0] FILTER_RESET_NEIGHBORS = 16'h0000;

  typedef logic [KEY_W-1:0] slk_filter_key_t;
  typedef logic [DEADLINE_W-1:0] slk_filter_deadline_t;

  // Settings, written only while the filter is disabled and its judge holds no enabled record
  typedef struct packed {
    slk_filter_action_e           xt_action;
    slk_filter_action_e           veto_action;
    logic [WINDOW_W-1:0]          xt_window;
    logic [WINDOW_W-1:0]          veto_window;
    logic [FILTER_CLASSES-1:0]    xt_source_class;
    logic [FILTER_CLASSES-1:0]    xt_target_class;
    logic [FILTER_FLAGS_W-1:0]    source_flag_reject;
    logic [FILTER_FLAGS_W-1:0]    veto_flag_reject;
    logic [FILTER_CHANNELS-1:0]   veto_channels;
  } slk_filter_settings_t;

  // Fields of a framed record
  typedef struct packed {
    slk_filter_key_t             key;
    logic [FILTER_CHANNEL_W-1:0] channel;
    logic [FILTER_CLASS_W-1:0]   class_code;
    logic [FILTER_FLAGS_W-1:0]   flags;
  } slk_filter_fields_t;

  // Extract the fields of a whole record
  function automatic slk_filter_fields_t slk_filter_fields(input logic [FILTER_RECORD_W-1:0] record);
    slk_filter_fields_t fields;
    fields.key = {record[slk_pkg::REC_TS_EXT_LSB+:slk_pkg::TS_EXT_W],
                  record[slk_pkg::REC_TS_LSB+:slk_pkg::TS_W],
                  record[slk_pkg::REC_FRAC_LSB+:slk_pkg::FRAC_W]};
    fields.channel = record[slk_pkg::REC_CHANNEL_LSB+:FILTER_CHANNEL_W];
    fields.class_code = record[slk_pkg::REC_CLASS_LSB+:FILTER_CLASS_W];
    fields.flags = record[slk_pkg::REC_FLAGS_LSB+:FILTER_FLAGS_W];
    return fields;
  endfunction

endpackage
