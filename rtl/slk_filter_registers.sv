// Filter registers and APB slave

module slk_filter_registers
  import slk_filter_pkg::*;
#(
    parameter int unsigned CHANNEL_COUNT_W = FILTER_CHANNEL_COUNT_W
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 psel,
    input  logic                                 penable,
    input  logic                                 pwrite,
    input  logic                          [15:0] paddr,
    input  logic                          [31:0] pwdata,
    input  logic                          [ 3:0] pstrb,
    input  logic                          [ 2:0] pprot,
    output logic                          [31:0] prdata,
    output logic                                 pready,
    output logic                                 pslverr,
    output logic                                 irq,
           slk_filter_config_if.registers        settings,
           slk_filter_count_if.registers         count,
           slk_filter_status_if.registers        status
);

  // Blocks of 16 words in the map, paddr[15:6], and the word slot inside a block, paddr[5:2]
  localparam int unsigned WORD_W = 14;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned BLOCK_W = WORD_W - SLOT_W;
  localparam logic [BLOCK_W-1:0] BLOCK_GLOBAL = FILTER_ADDR_ID[15:6];
  localparam logic [BLOCK_W-1:0] BLOCK_COUNTERS = FILTER_ADDR_COUNTERS[15:6];
  localparam logic [BLOCK_W-1:0] BLOCK_NEIGHBORS = FILTER_ADDR_NEIGHBORS[15:6];
  localparam logic [BLOCK_W-1:0] BLOCK_CROSSTALK = FILTER_ADDR_CHANNEL_CROSSTALK[15:6];
  localparam logic [BLOCK_W-1:0] BLOCK_VETOED = FILTER_ADDR_CHANNEL_VETOED[15:6];
  localparam int unsigned COUNTER_WORDS = 2 * FILTER_COUNTER_COUNT;

  // Slots of the global block
  localparam logic [SLOT_W-1:0] SLOT_ID = FILTER_ADDR_ID[5:2];
  localparam logic [SLOT_W-1:0] SLOT_VERSION = FILTER_ADDR_VERSION[5:2];
  localparam logic [SLOT_W-1:0] SLOT_CTRL = FILTER_ADDR_CTRL[5:2];
  localparam logic [SLOT_W-1:0] SLOT_STATUS = FILTER_ADDR_STATUS[5:2];
  localparam logic [SLOT_W-1:0] SLOT_XT_ACTION = FILTER_ADDR_XT_ACTION[5:2];
  localparam logic [SLOT_W-1:0] SLOT_VETO_ACTION = FILTER_ADDR_VETO_ACTION[5:2];
  localparam logic [SLOT_W-1:0] SLOT_XT_WINDOW = FILTER_ADDR_XT_WINDOW[5:2];
  localparam logic [SLOT_W-1:0] SLOT_VETO_WINDOW = FILTER_ADDR_VETO_WINDOW[5:2];
  localparam logic [SLOT_W-1:0] SLOT_XT_SOURCE_CLASS = FILTER_ADDR_XT_SOURCE_CLASS[5:2];
  localparam logic [SLOT_W-1:0] SLOT_XT_TARGET_CLASS = FILTER_ADDR_XT_TARGET_CLASS[5:2];
  localparam logic [SLOT_W-1:0] SLOT_SOURCE_FLAG_REJECT = FILTER_ADDR_SOURCE_FLAG_REJECT[5:2];
  localparam logic [SLOT_W-1:0] SLOT_VETO_FLAG_REJECT = FILTER_ADDR_VETO_FLAG_REJECT[5:2];
  localparam logic [SLOT_W-1:0] SLOT_VETO_CHANNELS = FILTER_ADDR_VETO_CHANNELS[5:2];

  // Width of an action field
  localparam int unsigned ACTION_W = $bits(slk_filter_action_e);

  // Clock of the access phase in which pready is driven
  localparam int unsigned WAIT_W = 2;
  localparam logic [WAIT_W-1:0] READY_WAIT = WAIT_W'(FILTER_WAIT_STATES - 1);

  // Sticky bits, STATUS[9:8] and their interrupt mask CTRL[9:8]
  localparam int unsigned STICKY_W = 2;
  localparam int unsigned STICKY_LSB = FILTER_STATUS_ORDER_ERROR;
  localparam int unsigned MASK_LSB = FILTER_CTRL_IRQ_ORDER_ERROR;
  localparam int unsigned STICKY_ORDER = FILTER_STATUS_ORDER_ERROR - STICKY_LSB;
  localparam int unsigned STICKY_FRAME = FILTER_STATUS_FRAME_ERROR - STICKY_LSB;

  // Delays that make every count show L_COUNT clocks after its event
  // The input and output strobes come a clock after their event, and the global counters show
  // an increment a clock after it. The judge strobes come L_JUDGE clocks after the arrival,
  // and the per-channel counts show them two clocks later.
  localparam int unsigned PORT_DELAY = L_COUNT - 2;
  localparam int unsigned JUDGE_DELAY = L_COUNT - L_JUDGE - 1;
  localparam int unsigned CHANNEL_LATENCY = 2;

  if (PORT_DELAY < 1 || JUDGE_DELAY < 1 || L_COUNT - L_JUDGE != CHANNEL_LATENCY)
  begin : gen_bad_latency
    $fatal(1, "slk_filter_registers: L_COUNT and L_JUDGE do not fit the count delays");
  end

  typedef enum logic [2:0] {
    TARGET_NONE,
    TARGET_GLOBAL,
    TARGET_COUNTER,
    TARGET_NEIGHBORS,
    TARGET_CROSSTALK,
    TARGET_VETOED
  } target_e;

  typedef struct packed {
    logic record_in;
    logic frame_error;
    logic record_out;
  } port_strobes_t;

  typedef struct packed {
    logic dropped;
    logic crosstalk;
    logic vetoed;
    logic order_error;
  } judge_strobes_t;

  // Find what a word address reaches
  function automatic target_e word_target(input logic [WORD_W-1:0] word);
    logic [BLOCK_W-1:0] block;
    logic [ SLOT_W-1:0] slot;
    block = word[WORD_W-1:SLOT_W];
    slot  = word[SLOT_W-1:0];
    if (block == BLOCK_GLOBAL && slot <= SLOT_VETO_CHANNELS) begin
      return TARGET_GLOBAL;
    end else if (block == BLOCK_COUNTERS && 32'(slot) < COUNTER_WORDS) begin
      return TARGET_COUNTER;
    end else if (block == BLOCK_NEIGHBORS) begin
      return TARGET_NEIGHBORS;
    end else if (block == BLOCK_CROSSTALK) begin
      return TARGET_CROSSTALK;
    end else if (block == BLOCK_VETOED) begin
      return TARGET_VETOED;
    end
    return TARGET_NONE;
  endfunction

  // Refuse unmapped and unaligned addresses and writes to read-only words
  function automatic logic address_error(input logic [15:0] address, input logic write);
    target_e target;
    logic read_only;
    target = word_target(address[15:2]);
    read_only = target == TARGET_COUNTER || target == TARGET_CROSSTALK
        || target == TARGET_VETOED || (target == TARGET_GLOBAL
        && (address[5:2] == SLOT_ID || address[5:2] == SLOT_VERSION));
    return address[1:0] != 2'b00 || target == TARGET_NONE || (write && read_only);
  endfunction

  // Mark the words that the write rule guards
  function automatic logic is_setting(input logic [WORD_W-1:0] word);
    target_e target;
    target = word_target(word);
    return target == TARGET_NEIGHBORS
        || (target == TARGET_GLOBAL && word[SLOT_W-1:0] >= SLOT_XT_ACTION);
  endfunction

  // Merge the enabled bytes of a write into a word
  function automatic logic [31:0] merge_bytes(
      input logic [31:0] old_value, input logic [31:0] new_value, input logic [3:0] strobe);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[lane*8+:8] = strobe[lane] ? new_value[lane*8+:8] : old_value[lane*8+:8];
    end
    return result;
  endfunction

  // Ignore the protection bits
  // Every access is served alike, so pprot is read nowhere.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_protection;
  assign unused_protection = ^pprot;
  /* verilator lint_on UNUSEDSIGNAL */

  // APB phases
  logic                                                                 access;
  logic                                                                 access_first;
  logic                                                                 ready_now;
  logic                 [              WAIT_W-1:0]                      wait_q;
  logic                                                                 pready_q;
  logic                                                                 pslverr_q;
  logic                 [                    31:0]                      prdata_q;

  // Access decoded in the first clock of the access phase
  target_e                                                              target_q;
  logic                 [              SLOT_W-1:0]                      slot_q;
  logic                                                                 write_q;
  logic                                                                 error_q;
  logic                                                                 setting_q;

  // Write judged in the clock before pready and applied in the clock of pready
  logic                 [                    31:0]                      register_word;
  logic                 [                     3:0]                      judge_strobe;
  logic                 [                    31:0]                      merged_word;
  logic                                                                 action_invalid;
  logic                                                                 locked;
  logic                                                                 refused;
  logic                 [                    31:0]                      write_word_q;
  logic                                                                 commit_q;
  logic                                                                 global_write;
  logic                                                                 neighbors_write;
  slk_filter_action_e                                                   written_action;

  // Control, settings and status
  logic                                                                 enable_q;
  logic                 [            STICKY_W-1:0]                      irq_mask_q;
  slk_filter_settings_t                                                 settings_q;
  logic                 [     FILTER_CHANNELS-1:0][FILTER_CHANNELS-1:0] neighbors_q;
  logic                                                                 idle_q;
  logic                 [            STICKY_W-1:0]                      sticky_q;
  logic                 [            STICKY_W-1:0]                      sticky_set;
  logic                 [            STICKY_W-1:0]                      sticky_clear;
  logic                                                                 irq_q;

  // Count strobes on their way to the counters
  port_strobes_t        [          PORT_DELAY-1:0]                      port_delay_q;
  judge_strobes_t       [         JUDGE_DELAY-1:0]                      judge_delay_q;
  port_strobes_t                                                        port_late;
  judge_strobes_t                                                       judge_late;
  logic                 [FILTER_COUNTER_COUNT-1:0]                      increment;

  // Counter reads
  logic                                                                 hold;
  logic                 [                    31:0]                      counter_low;
  logic                 [                    31:0]                      counter_holding;
  logic                 [                    31:0]                      channel_count;
  logic                 [                    31:0]                      read_word;

  // Follow the access phase
  // A transfer is abandoned when psel or penable falls before pready.
  assign access = psel && penable && !pready_q;
  assign access_first = access && wait_q == '0;
  assign ready_now = access && wait_q == READY_WAIT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (access) begin
      wait_q <= wait_q + WAIT_W'(1);
    end else begin
      wait_q <= '0;
    end
  end

  // Decode the address
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target_q  <= TARGET_NONE;
      slot_q    <= '0;
      write_q   <= 1'b0;
      error_q   <= 1'b0;
      setting_q <= 1'b0;
    end else if (access_first) begin
      target_q  <= word_target(paddr[15:2]);
      slot_q    <= paddr[5:2];
      write_q   <= pwrite;
      error_q   <= address_error(paddr, pwrite);
      setting_q <= is_setting(paddr[15:2]);
    end
  end

  // Read the addressed control, status or setting word
  always_comb begin
    register_word = '0;
    if (target_q == TARGET_NEIGHBORS) begin
      register_word = 32'(neighbors_q[slot_q]);
    end else begin
      case (slot_q)
        SLOT_ID: register_word = FILTER_ID;
        SLOT_VERSION: register_word = FILTER_VERSION;
        SLOT_CTRL: begin
          register_word[FILTER_CTRL_ENABLE] = enable_q;
          register_word[MASK_LSB+:STICKY_W] = irq_mask_q;
        end
        SLOT_STATUS: begin
          register_word[FILTER_STATUS_IDLE]   = idle_q;
          register_word[STICKY_LSB+:STICKY_W] = sticky_q;
        end
        SLOT_XT_ACTION: register_word = 32'(settings_q.xt_action);
        SLOT_VETO_ACTION: register_word = 32'(settings_q.veto_action);
        SLOT_XT_WINDOW: register_word = settings_q.xt_window;
        SLOT_VETO_WINDOW: register_word = settings_q.veto_window;
        SLOT_XT_SOURCE_CLASS: register_word = 32'(settings_q.xt_source_class);
        SLOT_XT_TARGET_CLASS: register_word = 32'(settings_q.xt_target_class);
        SLOT_SOURCE_FLAG_REJECT: register_word = 32'(settings_q.source_flag_reject);
        SLOT_VETO_FLAG_REJECT: register_word = 32'(settings_q.veto_flag_reject);
        SLOT_VETO_CHANNELS: register_word = 32'(settings_q.veto_channels);
        default: register_word = '0;
      endcase
    end
  end

  // Judge a write
  // A write with no byte enabled is judged as the same write with every byte enabled.
  assign judge_strobe = (pstrb == '0) ? 4'hF : pstrb;
  assign merged_word = merge_bytes(register_word, pwdata, judge_strobe);
  assign action_invalid = target_q == TARGET_GLOBAL
      && (slot_q == SLOT_XT_ACTION || slot_q == SLOT_VETO_ACTION)
      && merged_word[ACTION_W-1:0] > ACTION_DROP;
  assign locked = enable_q || status.busy;
  assign refused = write_q && ((setting_q && locked) || action_invalid);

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
      prdata_q  <= (ready_now && !write_q && !error_q) ? read_word : '0;
      commit_q  <= ready_now && write_q && !error_q && !refused && pstrb != '0;
    end
  end

  // Keep the word to write
  // STATUS takes the ones written, every other word the merged value.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_word_q <= '0;
    end else if (ready_now && write_q) begin
      if (target_q == TARGET_GLOBAL && slot_q == SLOT_STATUS) begin
        write_word_q <= merge_bytes('0, pwdata, pstrb);
      end else begin
        write_word_q <= merged_word;
      end
    end
  end

  // Gate the outputs during reset
  assign pready = pready_q && rst_n;
  assign pslverr = pslverr_q && rst_n;
  assign prdata = rst_n ? prdata_q : '0;

  // Split the committed write by target
  assign global_write = commit_q && target_q == TARGET_GLOBAL;
  assign neighbors_write = commit_q && target_q == TARGET_NEIGHBORS;

  // Write CTRL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q   <= 1'b0;
      irq_mask_q <= '0;
    end else if (global_write && slot_q == SLOT_CTRL) begin
      enable_q   <= write_word_q[FILTER_CTRL_ENABLE];
      irq_mask_q <= write_word_q[MASK_LSB+:STICKY_W];
    end
  end

  // Write the settings
  assign written_action = slk_filter_action_e'(write_word_q[ACTION_W-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settings_q <= '{
          xt_action: slk_filter_action_e'(FILTER_RESET_XT_ACTION),
          veto_action: slk_filter_action_e'(FILTER_RESET_VETO_ACTION),
          xt_window: FILTER_RESET_XT_WINDOW,
          veto_window: FILTER_RESET_VETO_WINDOW,
          xt_source_class: FILTER_RESET_XT_SOURCE_CLASS,
          xt_target_class: FILTER_RESET_XT_TARGET_CLASS,
          source_flag_reject: FILTER_RESET_SOURCE_FLAG_REJECT,
          veto_flag_reject: FILTER_RESET_VETO_FLAG_REJECT,
          veto_channels: FILTER_RESET_VETO_CHANNELS
      };
    end else if (global_write) begin
      case (slot_q)
        SLOT_XT_ACTION: settings_q.xt_action <= written_action;
        SLOT_VETO_ACTION: settings_q.veto_action <= written_action;
        SLOT_XT_WINDOW: settings_q.xt_window <= write_word_q[WINDOW_W-1:0];
        SLOT_VETO_WINDOW: settings_q.veto_window <= write_word_q[WINDOW_W-1:0];
        SLOT_XT_SOURCE_CLASS: settings_q.xt_source_class <= write_word_q[FILTER_CLASSES-1:0];
        SLOT_XT_TARGET_CLASS: settings_q.xt_target_class <= write_word_q[FILTER_CLASSES-1:0];
        SLOT_SOURCE_FLAG_REJECT: settings_q.source_flag_reject <= write_word_q[FILTER_FLAGS_W-1:0];
        SLOT_VETO_FLAG_REJECT: settings_q.veto_flag_reject <= write_word_q[FILTER_FLAGS_W-1:0];
        SLOT_VETO_CHANNELS: settings_q.veto_channels <= write_word_q[FILTER_CHANNELS-1:0];
        default: begin
        end
      endcase
    end
  end

  // Write the neighbor masks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      neighbors_q <= {FILTER_CHANNELS{FILTER_RESET_NEIGHBORS}};
    end else if (neighbors_write) begin
      neighbors_q[slot_q] <= write_word_q[FILTER_CHANNELS-1:0];
    end
  end

  // Drive the settings
  assign settings.enable   = enable_q;
  assign settings.rules = settings_q;

  for (genvar channel = 0; channel < FILTER_CHANNELS; channel++) begin : gen_neighbors
    assign settings.neighbors[channel] = neighbors_q[channel];
  end

  // Register the occupancy for IDLE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= !status.holding && status.judge_empty && status.output_empty;
    end
  end

  // Delay the count strobes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_delay_q  <= '0;
      judge_delay_q <= '0;
    end else begin
      port_delay_q[0] <= '{
          record_in: count.record_in,
          frame_error: count.frame_error,
          record_out: count.record_out
      };
      for (int stage = 1; stage < PORT_DELAY; stage++) begin
        port_delay_q[stage] <= port_delay_q[stage-1];
      end
      judge_delay_q[0] <= '{
          dropped: count.dropped,
          crosstalk: count.crosstalk,
          vetoed: count.vetoed,
          order_error: count.order_error
      };
      for (int stage = 1; stage < JUDGE_DELAY; stage++) begin
        judge_delay_q[stage] <= judge_delay_q[stage-1];
      end
    end
  end

  assign port_late = port_delay_q[PORT_DELAY-1];
  assign judge_late = judge_delay_q[JUDGE_DELAY-1];

  // Keep the sticky status bits
  // An event wins over a write of one in the same clock.
  assign sticky_set[STICKY_ORDER] = judge_late.order_error;
  assign sticky_set[STICKY_FRAME] = port_late.frame_error;
  assign sticky_clear = (global_write && slot_q == SLOT_STATUS)
      ? write_word_q[STICKY_LSB+:STICKY_W] : '0;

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
    increment[FILTER_COUNT_RECORDS_IN] = port_late.record_in;
    increment[FILTER_COUNT_RECORDS_OUT] = port_late.record_out;
    increment[FILTER_COUNT_DROPPED] = judge_late.dropped;
    increment[FILTER_COUNT_CROSSTALK] = judge_late.crosstalk;
    increment[FILTER_COUNT_VETOED] = judge_late.vetoed;
    increment[FILTER_COUNT_ORDER_ERRORS] = judge_late.order_error;
    increment[FILTER_COUNT_FRAME_ERRORS] = port_late.frame_error;
  end

  // Count
  // The per-channel counts take the judge's strobes as they come, because their add is
  // a clock longer than that of the global counters.
  assign hold = ready_now && !write_q && !error_q && target_q == TARGET_COUNTER && !slot_q[0];

  slk_filter_counters #(
      .CHANNEL_COUNT_W(CHANNEL_COUNT_W)
  ) u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .increment(increment),
      .channel_crosstalk(count.crosstalk),
      .channel_vetoed(count.vetoed),
      .channel(count.channel),
      .read_counter(slot_q[SLOT_W-1:1]),
      .hold(hold),
      .read_low(counter_low),
      .read_holding(counter_holding),
      .read_channel(slot_q),
      .read_vetoed(target_q == TARGET_VETOED),
      .read_count(channel_count)
  );

  // Pick the word of the access
  always_comb begin
    case (target_q)
      TARGET_GLOBAL, TARGET_NEIGHBORS: read_word = register_word;
      TARGET_COUNTER: read_word = slot_q[0] ? counter_holding : counter_low;
      TARGET_CROSSTALK, TARGET_VETOED: read_word = channel_count;
      default: read_word = '0;
    endcase
  end

endmodule
