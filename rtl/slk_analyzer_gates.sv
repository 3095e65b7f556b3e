// Coincidence-gate engine

module slk_analyzer_gates
  import slk_analyzer_pkg::*;
(
    input logic clk,
    input logic rst_n,

    slk_analyzer_control_if.gates control,

    slk_analyzer_read_if.reader trigger,
    slk_analyzer_read_if.reader ra_enter,
    slk_analyzer_read_if.reader ra_leave,
    slk_analyzer_read_if.reader a_enter,
    slk_analyzer_read_if.reader a_leave,

    slk_analyzer_increment_if.source ra,
    slk_analyzer_increment_if.source a
);

  localparam int unsigned TAP_RA_ENTER = 0;
  localparam int unsigned TAP_RA_LEAVE = 1;
  localparam int unsigned TAP_A_ENTER = 2;
  localparam int unsigned TAP_A_LEAVE = 3;
  localparam int unsigned SAMPLES_W = LONG_DELAY_W + 1;
  localparam int unsigned OFFSET_W = SAMPLES_W + UNITS_PER_SAMPLE_LOG2;
  localparam int unsigned BIN_MAX = MULT_BINS - 1;

  typedef logic [OFFSET_W-1:0] offset_t;

  // Gather the taps
  logic             [TAP_COUNT-1:0] tap_valid;
  slk_stored_time_t [TAP_COUNT-1:0] tap_time;
  logic             [TAP_COUNT-1:0] tap_ready;

  always_comb begin
    tap_valid[TAP_RA_ENTER] = ra_enter.valid;
    tap_valid[TAP_RA_LEAVE] = ra_leave.valid;
    tap_valid[TAP_A_ENTER] = a_enter.valid;
    tap_valid[TAP_A_LEAVE] = a_leave.valid;
    tap_time[TAP_RA_ENTER] = ra_enter.entry.time_units;
    tap_time[TAP_RA_LEAVE] = ra_leave.entry.time_units;
    tap_time[TAP_A_ENTER] = a_enter.entry.time_units;
    tap_time[TAP_A_LEAVE] = a_leave.entry.time_units;
    ra_enter.ready = tap_ready[TAP_RA_ENTER];
    ra_leave.ready = tap_ready[TAP_RA_LEAVE];
    a_enter.ready = tap_ready[TAP_A_ENTER];
    a_leave.ready = tap_ready[TAP_A_LEAVE];
  end

  // Gate edges in units behind the trigger
  // The configuration changes only while disabled, so these can lag it by a clock.
  logic [SAMPLES_W-1:0] predelay;
  logic [SAMPLES_W-1:0] gate;
  logic [SAMPLES_W-1:0] long_delay;
  offset_t [TAP_COUNT-1:0] offset_q;

  always_comb begin
    predelay = SAMPLES_W'(control.config_active.predelay);
    gate = SAMPLES_W'(control.config_active.gate);
    long_delay = SAMPLES_W'(control.config_active.long_delay);
  end

  always_ff @(posedge clk) begin
    offset_q[TAP_RA_ENTER] <= {predelay, UNITS_PER_SAMPLE_LOG2'(0)};
    offset_q[TAP_RA_LEAVE] <= {predelay + gate, UNITS_PER_SAMPLE_LOG2'(0)};
    offset_q[TAP_A_ENTER]  <= {long_delay + predelay, UNITS_PER_SAMPLE_LOG2'(0)};
    offset_q[TAP_A_LEAVE]  <= {long_delay + predelay + gate, UNITS_PER_SAMPLE_LOG2'(0)};
  end

  // Current trigger and tap state
  logic                                  current_valid_q;
  logic                                  current_counted_q;
  slk_history_ptr_t                      current_index_q;
  slk_stored_time_t [     TAP_COUNT-1:0] threshold_q;
  logic             [     TAP_COUNT-1:0] stopped_q;
  slk_history_ptr_t [     TAP_COUNT-1:0] position_q;
  slk_history_ptr_t                      break_index_q;
  logic                                  break_live_q;
  slk_history_ptr_t                      next_trigger_q;
  slk_history_ptr_t                      stored_count_q;
  slk_history_ptr_t                      release_index_q;
  logic                                  release_pending_q;

  // Result waiting for the histograms
  logic                                  result_valid_q;
  logic                                  result_counted_q;
  logic             [MULTIPLICITY_W-1:0] result_ra_q;
  logic             [MULTIPLICITY_W-1:0] result_a_q;
  logic             [    MULT_BIN_W-1:0] ra_bin_q;
  logic             [    MULT_BIN_W-1:0] a_bin_q;
  logic                                  ra_taken_q;
  logic                                  a_taken_q;

  logic             [     TAP_COUNT-1:0] at_trigger;
  logic             [     TAP_COUNT-1:0] before_break;
  logic             [     TAP_COUNT-1:0] reached;
  logic             [     TAP_COUNT-1:0] stop;
  logic                                  all_stopped;
  logic             [MULTIPLICITY_W-1:0] ra_count;
  logic             [MULTIPLICITY_W-1:0] a_count;
  logic                                  ra_fire;
  logic                                  a_fire;
  logic                                  ra_done;
  logic                                  a_done;
  logic                                  result_finish;
  logic                                  capture;
  logic                                  load;
  logic                                  stale_break;
  logic                                  release_due;
  logic                                  releasing;

  // Step the taps
  // A head before the latest break is passed without a compare, because its
  // stored time may have wrapped against the threshold.
  always_comb begin
    releasing = release_pending_q && !current_valid_q && next_trigger_q == release_index_q;
    for (int tap = 0; tap < TAP_COUNT; tap++) begin
      at_trigger[tap] = position_q[tap] == current_index_q;
      before_break[tap] = break_live_q && slk_ptr_before(position_q[tap], break_index_q);
      reached[tap] = !slk_stored_before(threshold_q[tap], tap_time[tap]);
      tap_ready[tap] = control.enable && tap_valid[tap] && ((current_valid_q && !stopped_q[tap]
          && !at_trigger[tap] && (before_break[tap] || reached[tap]))
          || (releasing && slk_ptr_before(position_q[tap], release_index_q)));
      stop[tap] = current_valid_q && !stopped_q[tap]
          && (at_trigger[tap] || (tap_valid[tap] && !before_break[tap] && !reached[tap]));
    end
    all_stopped = current_valid_q && &stopped_q;
  end

  // Form the multiplicities
  always_comb begin
    ra_count = position_q[TAP_RA_ENTER] - position_q[TAP_RA_LEAVE];
    a_count  = position_q[TAP_A_ENTER] - position_q[TAP_A_LEAVE];
  end

  // Hand the result to both histograms
  always_comb begin
    ra.valid = result_valid_q && result_counted_q && !ra_taken_q;
    ra.bin = BIN_INDEX_W'(ra_bin_q);
    a.valid = result_valid_q && result_counted_q && !a_taken_q;
    a.bin = BIN_INDEX_W'(a_bin_q);
    ra_fire = ra.valid && ra.ready;
    a_fire = a.valid && a.ready;
    ra_done = ra_taken_q || ra_fire;
    a_done = a_taken_q || a_fire;
    result_finish = result_valid_q && (!result_counted_q || (ra_done && a_done));
  end

  // Take the next trigger once the taps of this one have stopped
  always_comb begin
    capture = all_stopped && (!result_valid_q || result_finish);
    load = control.enable && trigger.valid && (!current_valid_q || capture);
    trigger.ready = load;
    stale_break = trigger.index - break_index_q >= HISTORY_PTR_W'(HISTORY_DEPTH);
    release_due = release_pending_q && !slk_ptr_before(trigger.index, release_index_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !control.enable) begin
      current_valid_q <= 1'b0;
      stopped_q <= '0;
      position_q <= '0;
      break_index_q <= '0;
      break_live_q <= 1'b0;
      next_trigger_q <= '0;
      stored_count_q <= '0;
      release_index_q <= '0;
      release_pending_q <= 1'b0;
    end else begin
      if (load) begin
        current_valid_q <= 1'b1;
        stopped_q <= '0;
      end else if (capture) begin
        current_valid_q <= 1'b0;
      end else begin
        stopped_q <= stopped_q | stop;
      end

      for (int tap = 0; tap < TAP_COUNT; tap++) begin
        if (tap_ready[tap]) begin
          position_q[tap] <= position_q[tap] + HISTORY_PTR_W'(1);
        end
      end

      if (load) begin
        next_trigger_q <= trigger.index + HISTORY_PTR_W'(1);
      end

      // Forget a break once no head can lie before it
      if (load && trigger.entry.break_mark) begin
        break_index_q <= trigger.index;
        break_live_q  <= 1'b1;
      end else if (load && release_due) begin
        break_index_q <= release_index_q;
        break_live_q  <= 1'b1;
      end else if (load && stale_break) begin
        break_live_q <= 1'b0;
      end

      if (control.input_strobe.stored) begin
        stored_count_q <= stored_count_q + HISTORY_PTR_W'(1);
      end

      // Release the events stored before a loss
      // Every event stored after the loss is the anchor or later, and no
      // counted trigger reaches back to the anchor, so once the triggers
      // stored before the loss are done the taps may pass all older events.
      // Otherwise a history filled by one trigger's A gate would stay full,
      // because only a later trigger moves the taps. A stored strobe in the
      // clock of the loss is taken as before it, which at worst releases the
      // anchor itself.
      if (control.lost) begin
        release_index_q   <= stored_count_q + HISTORY_PTR_W'(control.input_strobe.stored);
        release_pending_q <= 1'b1;
      end else if (load && release_due) begin
        release_pending_q <= 1'b0;
      end
    end
  end

  // Thresholds of the loaded trigger
  always_ff @(posedge clk) begin
    if (load) begin
      current_counted_q <= trigger.entry.counted;
      current_index_q   <= trigger.index;
      for (int tap = 0; tap < TAP_COUNT; tap++) begin
        threshold_q[tap] <= trigger.entry.time_units - STORED_TIME_W'(offset_q[tap]);
      end
    end
  end

  // Hold the result until both histograms take it
  always_ff @(posedge clk) begin
    if (!rst_n || !control.enable) begin
      result_valid_q <= 1'b0;
      result_counted_q <= 1'b0;
      ra_taken_q <= 1'b0;
      a_taken_q <= 1'b0;
    end else if (capture) begin
      result_valid_q <= 1'b1;
      result_counted_q <= current_counted_q;
      ra_taken_q <= 1'b0;
      a_taken_q <= 1'b0;
    end else if (result_finish) begin
      result_valid_q <= 1'b0;
      ra_taken_q <= 1'b0;
      a_taken_q <= 1'b0;
    end else begin
      ra_taken_q <= ra_done;
      a_taken_q  <= a_done;
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      result_ra_q <= ra_count;
      result_a_q <= a_count;
      ra_bin_q <= (ra_count > MULTIPLICITY_W'(BIN_MAX)) ? MULT_BIN_W'(BIN_MAX) : MULT_BIN_W'(ra_count);
      a_bin_q <= (a_count > MULTIPLICITY_W'(BIN_MAX)) ? MULT_BIN_W'(BIN_MAX) : MULT_BIN_W'(a_count);
    end
  end

  // Report the finished trigger
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      control.gate_done <= 1'b0;
    end else begin
      control.gate_done <= control.enable && result_valid_q && result_counted_q && ra_done && a_done;
    end
  end

  always_ff @(posedge clk) begin
    control.gate_result.ra <= result_ra_q;
    control.gate_result.a  <= result_a_q;
  end

endmodule
