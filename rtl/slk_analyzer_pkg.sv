// Multiplicity analyzer shared definitions

package slk_analyzer_pkg;

  // Event time in 1/64 sample: 64-bit stamp and 6-bit fraction
  localparam int unsigned EVENT_TIME_W = 70;
  localparam int unsigned STORED_TIME_W = 37;
  localparam int unsigned BREAK_GAP_LOG2 = 22;

  // History delay line
  localparam int unsigned HISTORY_DEPTH = 2048;
  localparam int unsigned HISTORY_ADDR_W = 11;
  localparam int unsigned HISTORY_PTR_W = HISTORY_ADDR_W + 1;
  localparam int unsigned HISTORY_ENTRY_W = STORED_TIME_W + 2;
  localparam int unsigned TAP_COUNT = 4;
  localparam int unsigned READER_COUNT = TAP_COUNT + 2;

  // Each reader fetches up to eight entries ahead. Fewer leave the RAM idle at long
  // gates, where one tap can take many steps for a trigger while the others wait.
  localparam int unsigned PREFETCH_DEPTH = 8;

  // Reader order in the round robin
  localparam int unsigned READER_GATE_TRIGGER = 0;
  localparam int unsigned READER_RA_ENTER = 1;
  localparam int unsigned READER_RA_LEAVE = 2;
  localparam int unsigned READER_A_ENTER = 3;
  localparam int unsigned READER_A_LEAVE = 4;
  localparam int unsigned READER_ROSSI_TRIGGER = 5;

  // Gate settings, in samples
  localparam int unsigned PREDELAY_W = 12;
  localparam int unsigned COINC_GATE_W = 12;
  localparam int unsigned LONG_DELAY_W = 15;
  localparam int unsigned UNITS_PER_SAMPLE_LOG2 = 6;

  // Multiplicities and their histograms
  localparam int unsigned MULTIPLICITY_W = HISTORY_PTR_W;
  localparam int unsigned MULT_BINS = 256;
  localparam int unsigned MULT_BIN_W = 8;

  // Rossi-alpha
  localparam int unsigned ROSSI_WINDOW = 32;
  localparam int unsigned ROSSI_SHIFT_W = 3;
  localparam int unsigned ROSSI_SHIFT_MAX = 6;
  localparam int unsigned ROSSI_BINS = 512;
  localparam int unsigned ROSSI_BIN_W = 9;

  // Histogram bins
  localparam int unsigned BIN_INDEX_W = ROSSI_BIN_W;
  localparam int unsigned BIN_VALUE_W = 32;

  // Counters and cycle
  localparam int unsigned COUNTER_W = 64;
  localparam int unsigned PRESET_W = 48;

  // Fixed timing seen at the ports, in clocks
  localparam int unsigned L_WARM = 4;
  localparam int unsigned L_COUNT = 3;
  localparam int unsigned REGISTER_WAIT_STATES = 2;
  localparam int unsigned HISTOGRAM_WAIT_STATES = 4;
  localparam int unsigned CLEAR_CLOCKS = 256;

  // From a host read request to its data, both from flops
  localparam int unsigned HOST_READ_LATENCY = 2;

  // Register offsets
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_VERSION = 16'h0004;
  localparam logic [15:0] ADDR_CTRL = 16'h0008;
  localparam logic [15:0] ADDR_COMMAND = 16'h000C;
  localparam logic [15:0] ADDR_STATUS = 16'h0010;
  localparam logic [15:0] ADDR_CHANNEL_MASK = 16'h0014;
  localparam logic [15:0] ADDR_CLASS_MASK = 16'h0018;
  localparam logic [15:0] ADDR_FLAG_REJECT_MASK = 16'h001C;
  localparam logic [15:0] ADDR_PREDELAY = 16'h0020;
  localparam logic [15:0] ADDR_GATE = 16'h0024;
  localparam logic [15:0] ADDR_LONG_DELAY = 16'h0028;
  localparam logic [15:0] ADDR_ROSSI_SHIFT = 16'h002C;
  localparam logic [15:0] ADDR_PRESET_LO = 16'h0030;
  localparam logic [15:0] ADDR_PRESET_HI = 16'h0034;
  localparam logic [15:0] ADDR_COUNTERS = 16'h0040;
  localparam logic [15:0] ADDR_HIST_RA = 16'h1000;
  localparam logic [15:0] ADDR_HIST_A = 16'h1400;
  localparam logic [15:0] ADDR_HIST_ROSSI = 16'h1800;

  localparam logic [31:0] ANALYZER_ID = 32'h534C_4B41;
  localparam logic [31:0] ANALYZER_VERSION = 32'h0000_0100;

  // Counter order from ADDR_COUNTERS, two words each
  typedef enum logic [3:0] {
    COUNT_RECORDS         = 4'd0,
    COUNT_SELECTED        = 4'd1,
    COUNT_STORED          = 4'd2,
    COUNT_TRIGGERS        = 4'd3,
    COUNT_HISTORY_DROPS   = 4'd4,
    COUNT_ORDER_ERRORS    = 4'd5,
    COUNT_FRAME_ERRORS    = 4'd6,
    COUNT_UPSTREAM_LOSS   = 4'd7,
    COUNT_ROSSI_PAIRS     = 4'd8,
    COUNT_ROSSI_TRUNCATED = 4'd9,
    COUNT_RUN_CLOCKS      = 4'd10,
    COUNT_SUM_RA          = 4'd11,
    COUNT_SUM_A           = 4'd12
  } slk_analyzer_counter_e;

  localparam int unsigned COUNTER_COUNT = 13;

  // CTRL fields
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_IRQ_DONE = 8;
  localparam int unsigned CTRL_IRQ_LOST = 9;
  localparam int unsigned CTRL_IRQ_SATURATED = 10;

  // COMMAND fields
  localparam int unsigned COMMAND_START = 0;
  localparam int unsigned COMMAND_STOP = 1;
  localparam int unsigned COMMAND_CLEAR = 2;

  // STATUS fields
  localparam int unsigned STATUS_ENABLED = 0;
  localparam int unsigned STATUS_WARM = 1;
  localparam int unsigned STATUS_RUNNING = 2;
  localparam int unsigned STATUS_DRAINING = 3;
  localparam int unsigned STATUS_CLEARING = 4;
  localparam int unsigned STATUS_DONE = 8;
  localparam int unsigned STATUS_LOST = 9;
  localparam int unsigned STATUS_SATURATED = 10;

  // Reset values of the configuration
  localparam logic [15:0] RESET_CHANNEL_MASK = 16'hFFFF;
  localparam logic [3:0] RESET_CLASS_MASK = 4'h2;
  localparam logic [15:0] RESET_FLAG_REJECT_MASK = 16'h0000;
  localparam logic [PREDELAY_W-1:0] RESET_PREDELAY = 12'd16;
  localparam logic [COINC_GATE_W-1:0] RESET_GATE = 12'd1024;
  localparam logic [LONG_DELAY_W-1:0] RESET_LONG_DELAY = 15'd16384;
  localparam logic [ROSSI_SHIFT_W-1:0] RESET_ROSSI_SHIFT = 3'd6;

  typedef logic [EVENT_TIME_W-1:0] slk_event_time_t;
  typedef logic [STORED_TIME_W-1:0] slk_stored_time_t;
  typedef logic [HISTORY_PTR_W-1:0] slk_history_ptr_t;

  // One history entry
  typedef struct packed {
    logic             break_mark;
    logic             counted;
    slk_stored_time_t time_units;
  } slk_history_entry_t;

  // Configuration, written only while disabled
  typedef struct packed {
    logic [15:0]               channel_mask;
    logic [3:0]                class_mask;
    logic [15:0]               flag_reject_mask;
    logic [PREDELAY_W-1:0]     predelay;
    logic [COINC_GATE_W-1:0]   gate;
    logic [LONG_DELAY_W-1:0]   long_delay;
    logic [ROSSI_SHIFT_W-1:0]  rossi_shift;
  } slk_analyzer_config_t;

  // Input counter strobes, one clock each
  typedef struct packed {
    logic record;
    logic selected;
    logic stored;
    logic trigger;
    logic history_drop;
    logic order_error;
    logic frame_error;
    logic upstream_loss;
  } slk_input_strobe_t;

  // Gate engine result of one counted trigger
  typedef struct packed {
    logic [MULTIPLICITY_W-1:0] ra;
    logic [MULTIPLICITY_W-1:0] a;
  } slk_gate_result_t;

  // Serial-number order of stored times
  function automatic logic slk_stored_before(input slk_stored_time_t a, input slk_stored_time_t b);
    slk_stored_time_t difference;
    difference = a - b;
    return difference[STORED_TIME_W-1];
  endfunction

  // Serial-number order of history pointers
  function automatic logic slk_ptr_before(input slk_history_ptr_t a, input slk_history_ptr_t b);
    slk_history_ptr_t difference;
    difference = a - b;
    return difference[HISTORY_PTR_W-1];
  endfunction

endpackage
