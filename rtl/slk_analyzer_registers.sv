// Analyzer registers and APB slave

module slk_analyzer_registers
  import slk_analyzer_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    psel,
    input  logic                                    penable,
    input  logic                                    pwrite,
    input  logic                             [15:0] paddr,
    input  logic                             [31:0] pwdata,
    input  logic                             [ 3:0] pstrb,
    input  logic                             [ 2:0] pprot,
    output logic                             [31:0] prdata,
    output logic                                    pready,
    output logic                                    pslverr,
    output logic                                    irq,
           slk_analyzer_control_if.registers        control,
           slk_analyzer_host_if.registers           host_ra,
           slk_analyzer_host_if.registers           host_a,
           slk_analyzer_host_if.registers           host_rossi
);

  // Word address, paddr[15:2]
  localparam int unsigned WORD_W = 14;
  localparam logic [WORD_W-1:0] WORD_ID = ADDR_ID[15:2];
  localparam logic [WORD_W-1:0] WORD_VERSION = ADDR_VERSION[15:2];
  localparam logic [WORD_W-1:0] WORD_CTRL = ADDR_CTRL[15:2];
  localparam logic [WORD_W-1:0] WORD_COMMAND = ADDR_COMMAND[15:2];
  localparam logic [WORD_W-1:0] WORD_STATUS = ADDR_STATUS[15:2];
  localparam logic [WORD_W-1:0] WORD_CHANNEL_MASK = ADDR_CHANNEL_MASK[15:2];
  localparam logic [WORD_W-1:0] WORD_CLASS_MASK = ADDR_CLASS_MASK[15:2];
  localparam logic [WORD_W-1:0] WORD_FLAG_REJECT_MASK = ADDR_FLAG_REJECT_MASK[15:2];
  localparam logic [WORD_W-1:0] WORD_PREDELAY = ADDR_PREDELAY[15:2];
  localparam logic [WORD_W-1:0] WORD_GATE = ADDR_GATE[15:2];
  localparam logic [WORD_W-1:0] WORD_LONG_DELAY = ADDR_LONG_DELAY[15:2];
  localparam logic [WORD_W-1:0] WORD_ROSSI_SHIFT = ADDR_ROSSI_SHIFT[15:2];
  localparam logic [WORD_W-1:0] WORD_PRESET_LO = ADDR_PRESET_LO[15:2];
  localparam logic [WORD_W-1:0] WORD_PRESET_HI = ADDR_PRESET_HI[15:2];
  localparam logic [WORD_W-1:0] WORD_COUNTERS = ADDR_COUNTERS[15:2];
  localparam logic [WORD_W-1:0] WORD_COUNTERS_END = WORD_COUNTERS + WORD_W'(2 * COUNTER_COUNT);
  localparam int unsigned COUNTER_INDEX_W = 4;

  // Histogram windows
  localparam logic [3:0] WINDOW_PAGE = ADDR_HIST_RA[15:12];
  localparam int unsigned WINDOW_SELECT_LSB = 10;
  localparam logic [1:0] WINDOW_RA = ADDR_HIST_RA[11:10];
  localparam logic [1:0] WINDOW_A = ADDR_HIST_A[11:10];

  // Phase of the access in which pready is driven
  localparam int unsigned PHASE_W = 3;
  localparam logic [PHASE_W-1:0] REGISTER_READY_PHASE = PHASE_W'(REGISTER_WAIT_STATES - 1);
  localparam logic [PHASE_W-1:0] WINDOW_READY_PHASE = PHASE_W'(HISTOGRAM_WAIT_STATES - 1);

  // Cycle and sweep
  localparam int unsigned HALF_PRESET_W = PRESET_W / 2;
  localparam int unsigned CLEAR_COUNT_W = $clog2(CLEAR_CLOCKS + 1);
  localparam int unsigned OUTSTANDING_W = HISTORY_PTR_W + 2;
  localparam int unsigned COMMAND_W = 3;
  localparam int unsigned STICKY_W = 3;

  typedef enum logic [1:0] {
    KIND_NONE,
    KIND_REGISTER,
    KIND_COUNTER,
    KIND_WINDOW
  } access_kind_e;

  typedef enum logic [1:0] {
    CYCLE_IDLE,
    CYCLE_RUNNING,
    CYCLE_DRAINING
  } cycle_state_e;

  // Find what a word address reaches
  function automatic access_kind_e word_kind(input logic [WORD_W-1:0] word);
    access_kind_e kind;
    kind = KIND_NONE;
    if (word[WORD_W-1-:4] == WINDOW_PAGE) begin
      kind = KIND_WINDOW;
    end else if (word <= WORD_PRESET_HI) begin
      kind = KIND_REGISTER;
    end else if (word >= WORD_COUNTERS && word < WORD_COUNTERS_END) begin
      kind = KIND_COUNTER;
    end
    return kind;
  endfunction

  // Refuse unmapped, misaligned and read-only targets
  function automatic logic access_error(input logic [15:0] address, input logic write);
    logic [WORD_W-1:0] word;
    access_kind_e kind;
    word = address[15:2];
    kind = word_kind(word);
    return address[1:0] != 2'b00 || kind == KIND_NONE
        || (write && (kind == KIND_COUNTER || kind == KIND_WINDOW
                      || word == WORD_ID || word == WORD_VERSION));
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

  // Ignore the protection bits
  // The slave serves every access alike, so pprot is read nowhere.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_protection;
  assign unused_protection = ^pprot;
  /* verilator lint_on UNUSEDSIGNAL */

  // APB phases
  logic                                                           access;
  logic                                                           access_first;
  logic                 [        PHASE_W-1:0]                     phase_q;
  logic                                                           ready_now;
  logic                                                           pready_q;
  logic                                                           pslverr_q;
  logic                 [               31:0]                     prdata_q;
  logic                 [         WORD_W-1:0]                     word_q;
  access_kind_e                                                   kind_q;
  logic                                                           write_q;
  logic                                                           error_q;
  logic                                                           commit_q;
  logic                                                           refused;

  // Histogram reads
  logic                                                           request_ra_q;
  logic                                                           request_a_q;
  logic                                                           request_rossi_q;
  logic                 [    BIN_INDEX_W-1:0]                     read_bin_q;
  logic                                                           window_request;
  logic                 [               31:0]                     window_word;

  // Settings
  logic                                                           enable_q;
  logic                 [                2:0]                     irq_mask_q;
  slk_analyzer_config_t                                           config_q;
  logic                 [       PRESET_W-1:0]                     preset_q;
  logic                                                           enable_next;
  logic                 [               31:0]                     merged;

  // Commands
  logic                 [      COMMAND_W-1:0]                     command_bits;
  logic                                                           start_q;
  logic                                                           stop_q;
  logic                                                           clear_q;

  // Cycle
  cycle_state_e                                                   cycle_q;
  cycle_state_e                                                   cycle_next;
  logic                                                           timed_q;
  logic                 [  HALF_PRESET_W-1:0]                     remaining_low_q;
  logic                 [  HALF_PRESET_W-1:0]                     remaining_high_q;
  logic                                                           last_running_clock;
  logic                                                           drain_end;
  logic                 [  OUTSTANDING_W-1:0]                     gate_outstanding_q;
  logic                 [  OUTSTANDING_W-1:0]                     rossi_outstanding_q;
  logic                 [  CLEAR_COUNT_W-1:0]                     clear_count_q;
  logic                 [  CLEAR_COUNT_W-1:0]                     clear_count_next;

  // Engine reports, registered once
  logic                                                           gate_done_q;
  slk_gate_result_t                                               gate_result_q;
  logic                                                           rossi_pair_q;
  logic                                                           rossi_truncated_q;
  logic                                                           rossi_done_q;

  // Status
  logic                 [       STICKY_W-1:0]                     sticky_q;
  logic                 [       STICKY_W-1:0]                     sticky_set;
  logic                 [       STICKY_W-1:0]                     sticky_clear;
  logic                                                           irq_q;
  logic                 [               31:0]                     status_word;

  // Counters
  logic                 [  COUNTER_COUNT-1:0][MULTIPLICITY_W-1:0] increment;
  logic                 [COUNTER_INDEX_W-1:0]                     counter_index;
  logic                 [               31:0]                     counter_low;
  logic                 [               31:0]                     counter_high;
  logic                                                           counter_carry;
  logic                                                           holding_carry_q;
  logic                 [               31:0]                     holding_q;
  logic                 [               31:0]                     read_word;

  // Track the access phase
  // A transfer is abandoned when psel or penable falls before it completes.
  assign access = psel && penable;
  assign access_first = access && phase_q == '0 && !pready_q;
  assign ready_now = access && !pready_q
      && phase_q == ((kind_q == KIND_WINDOW) ? WINDOW_READY_PHASE : REGISTER_READY_PHASE);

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
      kind_q <= KIND_NONE;
    end else if (access_first) begin
      kind_q <= word_kind(paddr[15:2]);
    end
  end

  always_ff @(posedge clk) begin
    if (access_first) begin
      word_q  <= paddr[15:2];
      write_q <= pwrite;
      error_q <= access_error(paddr, pwrite);
    end
  end

  assign command_bits = pwdata[COMMAND_W-1:0] & {COMMAND_W{pstrb[0]}};
  assign enable_next  = pstrb[0] ? pwdata[CTRL_ENABLE] : enable_q;

  // Judge a write by the state of the clock with pready
  // That state is the next state of this clock, because no other write can land in between.
  always_comb begin
    refused = 1'b0;
    if (write_q && kind_q == KIND_REGISTER) begin
      case (word_q)
        WORD_COMMAND: begin
          refused = (command_bits & (command_bits - COMMAND_W'(1))) != '0 ||
              (command_bits[COMMAND_START] &&
               (!enable_q || cycle_next != CYCLE_IDLE || clear_count_next != '0)) ||
              (command_bits[COMMAND_STOP] && cycle_next != CYCLE_RUNNING) ||
              (command_bits[COMMAND_CLEAR] && cycle_next != CYCLE_IDLE);
        end
        WORD_CTRL: refused = enable_next != enable_q && cycle_next != CYCLE_IDLE;
        WORD_CHANNEL_MASK, WORD_CLASS_MASK, WORD_FLAG_REJECT_MASK, WORD_PREDELAY, WORD_GATE,
            WORD_LONG_DELAY, WORD_ROSSI_SHIFT, WORD_PRESET_LO, WORD_PRESET_HI:
        refused = enable_q;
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
      commit_q  <= ready_now && write_q && !error_q && !refused;
      if (ready_now) begin
        prdata_q <= (write_q || error_q) ? '0 : (kind_q == KIND_WINDOW) ? window_word : read_word;
      end else begin
        prdata_q <= '0;
      end
    end
  end

  // Gate the outputs during reset
  assign pready  = pready_q && rst_n;
  assign pslverr = pslverr_q && rst_n;
  assign prdata  = rst_n ? prdata_q : '0;

  // Take the command strobes for the clock with pready
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q <= 1'b0;
      stop_q  <= 1'b0;
      clear_q <= 1'b0;
    end else begin
      start_q <= 1'b0;
      stop_q  <= 1'b0;
      clear_q <= 1'b0;
      if (ready_now && write_q && !error_q && !refused && kind_q == KIND_REGISTER
          && word_q == WORD_COMMAND) begin
        start_q <= command_bits[COMMAND_START];
        stop_q  <= command_bits[COMMAND_STOP];
        clear_q <= command_bits[COMMAND_CLEAR];
      end
    end
  end

  // Write the settings
  always_comb begin
    merged = '0;
    case (word_q)
      WORD_CHANNEL_MASK: merged = merge_bytes(32'(config_q.channel_mask), pwdata, pstrb);
      WORD_CLASS_MASK: merged = merge_bytes(32'(config_q.class_mask), pwdata, pstrb);
      WORD_FLAG_REJECT_MASK: merged = merge_bytes(32'(config_q.flag_reject_mask), pwdata, pstrb);
      WORD_PREDELAY: merged = merge_bytes(32'(config_q.predelay), pwdata, pstrb);
      WORD_GATE: merged = merge_bytes(32'(config_q.gate), pwdata, pstrb);
      WORD_LONG_DELAY: merged = merge_bytes(32'(config_q.long_delay), pwdata, pstrb);
      WORD_ROSSI_SHIFT: merged = merge_bytes(32'(config_q.rossi_shift), pwdata, pstrb);
      WORD_PRESET_LO: merged = merge_bytes(preset_q[31:0], pwdata, pstrb);
      WORD_PRESET_HI: merged = merge_bytes(32'(preset_q[PRESET_W-1:32]), pwdata, pstrb);
      default: merged = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      irq_mask_q <= '0;
      config_q <= '{
          channel_mask: RESET_CHANNEL_MASK,
          class_mask: RESET_CLASS_MASK,
          flag_reject_mask: RESET_FLAG_REJECT_MASK,
          predelay: RESET_PREDELAY,
          gate: RESET_GATE,
          long_delay: RESET_LONG_DELAY,
          rossi_shift: RESET_ROSSI_SHIFT
      };
      preset_q <= '0;
    end else if (commit_q && kind_q == KIND_REGISTER) begin
      case (word_q)
        WORD_CTRL: begin
          enable_q <= enable_next;
          if (pstrb[1]) begin
            irq_mask_q <= pwdata[CTRL_IRQ_SATURATED:CTRL_IRQ_DONE];
          end
        end
        WORD_CHANNEL_MASK: config_q.channel_mask <= merged[15:0];
        WORD_CLASS_MASK: config_q.class_mask <= merged[3:0];
        WORD_FLAG_REJECT_MASK: config_q.flag_reject_mask <= merged[15:0];
        WORD_PREDELAY:
        config_q.predelay <= (merged[PREDELAY_W-1:0] == '0) ? PREDELAY_W'(1)
                                                                          : merged[PREDELAY_W-1:0];
        WORD_GATE:
        config_q.gate <= (merged[COINC_GATE_W-1:0] == '0) ? COINC_GATE_W'(1)
                                                                     : merged[COINC_GATE_W-1:0];
        WORD_LONG_DELAY: config_q.long_delay <= merged[LONG_DELAY_W-1:0];
        WORD_ROSSI_SHIFT: begin
          config_q.rossi_shift <= (32'(merged[ROSSI_SHIFT_W-1:0]) > ROSSI_SHIFT_MAX)
              ? ROSSI_SHIFT_W'(ROSSI_SHIFT_MAX) : merged[ROSSI_SHIFT_W-1:0];
        end
        WORD_PRESET_LO: preset_q[31:0] <= merged;
        WORD_PRESET_HI: preset_q[PRESET_W-1:32] <= merged[PRESET_W-33:0];
        default: begin
        end
      endcase
    end
  end

  assign control.enable = enable_q;
  assign control.config_active = config_q;

  // Register the engine reports before counting
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gate_done_q <= 1'b0;
      rossi_pair_q <= 1'b0;
      rossi_truncated_q <= 1'b0;
      rossi_done_q <= 1'b0;
    end else begin
      gate_done_q <= control.gate_done;
      rossi_pair_q <= control.rossi_pair;
      rossi_truncated_q <= control.rossi_truncated;
      rossi_done_q <= control.rossi_done;
    end
  end

  always_ff @(posedge clk) begin
    gate_result_q <= control.gate_result;
  end

  // Follow the counted triggers through both engines
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gate_outstanding_q  <= '0;
      rossi_outstanding_q <= '0;
    end else begin
      gate_outstanding_q <= gate_outstanding_q + OUTSTANDING_W'(control.input_strobe.trigger)
          - OUTSTANDING_W'(gate_done_q);
      rossi_outstanding_q <= rossi_outstanding_q + OUTSTANDING_W'(control.input_strobe.trigger)
          - OUTSTANDING_W'(rossi_done_q);
    end
  end

  // Run the measurement cycle
  // The preset count is two halves, so the last clock is found without a 48-bit compare.
  assign last_running_clock = timed_q && remaining_high_q == '0
      && remaining_low_q == HALF_PRESET_W'(1);
  assign drain_end = cycle_q == CYCLE_DRAINING && !control.input_busy
      && !control.input_strobe.trigger && gate_outstanding_q == '0 && rossi_outstanding_q == '0
      && host_ra.idle && host_a.idle && host_rossi.idle;

  always_comb begin
    cycle_next = cycle_q;
    case (cycle_q)
      CYCLE_IDLE: cycle_next = start_q ? CYCLE_RUNNING : CYCLE_IDLE;
      CYCLE_RUNNING: cycle_next = (stop_q || last_running_clock) ? CYCLE_DRAINING : CYCLE_RUNNING;
      CYCLE_DRAINING: cycle_next = drain_end ? CYCLE_IDLE : CYCLE_DRAINING;
      default: cycle_next = CYCLE_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q <= CYCLE_IDLE;
      timed_q <= 1'b0;
    end else begin
      cycle_q <= cycle_next;
      if (start_q) begin
        timed_q <= preset_q != '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_q) begin
      remaining_low_q  <= preset_q[HALF_PRESET_W-1:0];
      remaining_high_q <= preset_q[PRESET_W-1:HALF_PRESET_W];
    end else if (cycle_q == CYCLE_RUNNING) begin
      remaining_low_q <= remaining_low_q - HALF_PRESET_W'(1);
      if (remaining_low_q == '0) begin
        remaining_high_q <= remaining_high_q - HALF_PRESET_W'(1);
      end
    end
  end

  assign control.running = cycle_q == CYCLE_RUNNING;

  // Sweep the histograms
  assign clear_count_next = clear_q ? CLEAR_COUNT_W'(CLEAR_CLOCKS)
      : (clear_count_q != '0) ? clear_count_q - CLEAR_COUNT_W'(1) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_count_q <= '0;
    end else begin
      clear_count_q <= clear_count_next;
    end
  end

  assign host_ra.clear = clear_count_q != '0;
  assign host_a.clear = clear_count_q != '0;
  assign host_rossi.clear = clear_count_q != '0;

  // Keep the sticky status bits
  // A new event wins over a write of one in the same clock.
  assign sticky_set = {
    host_ra.saturated || host_a.saturated || host_rossi.saturated, control.lost, drain_end
  };
  assign sticky_clear = (commit_q && kind_q == KIND_REGISTER && word_q == WORD_STATUS)
      ? pwdata[STATUS_SATURATED:STATUS_DONE] & {STICKY_W{pstrb[1]}} : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sticky_q <= '0;
      irq_q <= 1'b0;
    end else begin
      sticky_q <= sticky_set | (sticky_q & ~sticky_clear & ~{2'b00, start_q});
      irq_q <= (sticky_q & irq_mask_q) != '0;
    end
  end

  assign irq = irq_q && rst_n;

  always_comb begin
    status_word = '0;
    status_word[STATUS_ENABLED] = enable_q;
    status_word[STATUS_WARM] = control.warm;
    status_word[STATUS_RUNNING] = cycle_q == CYCLE_RUNNING;
    status_word[STATUS_DRAINING] = cycle_q == CYCLE_DRAINING;
    status_word[STATUS_CLEARING] = clear_count_q != '0;
    status_word[STATUS_SATURATED:STATUS_DONE] = sticky_q;
  end

  // Gather the counter increments
  always_comb begin
    increment = '0;
    increment[COUNT_RECORDS] = MULTIPLICITY_W'(control.input_strobe.record);
    increment[COUNT_SELECTED] = MULTIPLICITY_W'(control.input_strobe.selected);
    increment[COUNT_STORED] = MULTIPLICITY_W'(control.input_strobe.stored);
    increment[COUNT_TRIGGERS] = MULTIPLICITY_W'(control.input_strobe.trigger);
    increment[COUNT_HISTORY_DROPS] = MULTIPLICITY_W'(control.input_strobe.history_drop);
    increment[COUNT_ORDER_ERRORS] = MULTIPLICITY_W'(control.input_strobe.order_error);
    increment[COUNT_FRAME_ERRORS] = MULTIPLICITY_W'(control.input_strobe.frame_error);
    increment[COUNT_UPSTREAM_LOSS] = MULTIPLICITY_W'(control.input_strobe.upstream_loss);
    increment[COUNT_ROSSI_PAIRS] = MULTIPLICITY_W'(rossi_pair_q);
    increment[COUNT_ROSSI_TRUNCATED] = MULTIPLICITY_W'(rossi_truncated_q);
    increment[COUNT_RUN_CLOCKS] = MULTIPLICITY_W'(cycle_q == CYCLE_RUNNING && control.warm);
    increment[COUNT_SUM_RA] = gate_done_q ? gate_result_q.ra : '0;
    increment[COUNT_SUM_A] = gate_done_q ? gate_result_q.a : '0;
  end

  assign counter_index = COUNTER_INDEX_W'((word_q - WORD_COUNTERS) >> 1);

  slk_analyzer_counters #(
      .INCREMENT_W(MULTIPLICITY_W)
  ) u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .increment(increment),
      .clear(clear_q),
      .read_index(counter_index),
      .read_low(counter_low),
      .read_high(counter_high),
      .read_carry(counter_carry)
  );

  // Hold the high word of the counter read last, with its carry still to add
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holding_q <= '0;
      holding_carry_q <= 1'b0;
    end else if (ready_now && !write_q && !error_q && kind_q == KIND_COUNTER && !word_q[0]) begin
      holding_q <= counter_high;
      holding_carry_q <= counter_carry;
    end
  end

  // Read the registers
  always_comb begin
    read_word = '0;
    if (kind_q == KIND_COUNTER) begin
      read_word = word_q[0] ? holding_q + 32'(holding_carry_q) : counter_low;
    end else begin
      case (word_q)
        WORD_ID: read_word = ANALYZER_ID;
        WORD_VERSION: read_word = ANALYZER_VERSION;
        WORD_CTRL: begin
          read_word[CTRL_ENABLE] = enable_q;
          read_word[CTRL_IRQ_SATURATED:CTRL_IRQ_DONE] = irq_mask_q;
        end
        WORD_STATUS: read_word = status_word;
        WORD_CHANNEL_MASK: read_word = 32'(config_q.channel_mask);
        WORD_CLASS_MASK: read_word = 32'(config_q.class_mask);
        WORD_FLAG_REJECT_MASK: read_word = 32'(config_q.flag_reject_mask);
        WORD_PREDELAY: read_word = 32'(config_q.predelay);
        WORD_GATE: read_word = 32'(config_q.gate);
        WORD_LONG_DELAY: read_word = 32'(config_q.long_delay);
        WORD_ROSSI_SHIFT: read_word = 32'(config_q.rossi_shift);
        WORD_PRESET_LO: read_word = preset_q[31:0];
        WORD_PRESET_HI: read_word = 32'(preset_q[PRESET_W-1:32]);
        default: read_word = '0;
      endcase
    end
  end

  // Request a bin in the second access clock
  // A window read that starts while the sweep runs is answered with 0 and leaves the RAMs alone.
  assign window_request = access_first && !pwrite && !access_error(
      paddr, pwrite
  ) && word_kind(
      paddr[15:2]
  ) == KIND_WINDOW && clear_count_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_ra_q <= 1'b0;
      request_a_q <= 1'b0;
      request_rossi_q <= 1'b0;
    end else begin
      request_ra_q <= window_request && paddr[WINDOW_SELECT_LSB+:2] == WINDOW_RA;
      request_a_q <= window_request && paddr[WINDOW_SELECT_LSB+:2] == WINDOW_A;
      request_rossi_q <= window_request && paddr[WINDOW_SELECT_LSB+1];
    end
  end

  always_ff @(posedge clk) begin
    if (window_request) begin
      read_bin_q <= paddr[WINDOW_SELECT_LSB+1] ? paddr[BIN_INDEX_W+1:2]
                                               : {1'b0, paddr[MULT_BIN_W+1:2]};
    end
  end

  assign host_ra.read_request = request_ra_q;
  assign host_a.read_request = request_a_q;
  assign host_rossi.read_request = request_rossi_q;
  assign host_ra.read_bin = read_bin_q;
  assign host_a.read_bin = read_bin_q;
  assign host_rossi.read_bin = read_bin_q;

  // Take the bin two clocks after the request
  always_comb begin
    window_word = '0;
    if (host_ra.read_valid) begin
      window_word = host_ra.read_data;
    end else if (host_a.read_valid) begin
      window_word = host_a.read_data;
    end else if (host_rossi.read_valid) begin
      window_word = host_rossi.read_data;
    end
  end

endmodule
