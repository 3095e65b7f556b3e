// Gate integrator

module slk_integrator
  import slk_pkg::*;
#(
    localparam int unsigned BANKS = 2,
    localparam int unsigned BANK_ADDRESS_W = DL_ADDR_W - 1
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic               [        PRE_W-1:0]                     pre,
    input  logic               [       GATE_W-1:0]                     short_len,
    input  logic               [TAIL_OFFSET_W-1:0]                     tail_start,
    input  logic               [       GATE_W-1:0]                     long_len,
    input  logic               [TAIL_WINDOW_W-1:0]                     tail_window,
           slk_sample_if.sink                                          samples,
           slk_trigger_if.sink                                         trigger,
           slk_mark_if.sink                                            mark,
    output logic               [        BANKS-1:0]                     ram_enable,
    output logic               [        BANKS-1:0]                     ram_write,
    output logic               [        BANKS-1:0][BANK_ADDRESS_W-1:0] ram_address,
    output logic               [        BANKS-1:0][     DL_WORD_W-1:0] ram_write_data,
    input  logic               [        BANKS-1:0][     DL_WORD_W-1:0] ram_read_data,
           slk_event_if.source                                         events,
    output logic                                                       lost,
    output logic                                                       queue_full,
    output logic                                                       empty
);

  localparam int unsigned SLOTS = OPEN_DEPTH;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned POINTER_W = SLOT_W + 1;
  localparam int unsigned HISTORY_CLEAR_W = 6;
  localparam int unsigned TRIGGER_AGE_W = 14;
  localparam int unsigned MARK_HISTORY_W = 7;

  // Wait after a warm-up starts before the history is cleared. Triggers and
  // marks whose onsets precede the warm-up arrive up to about 32 clocks late,
  // and nothing new arrives during warm-up.
  localparam logic [HISTORY_CLEAR_W-1:0] HISTORY_CLEAR_DELAY = 6'd40;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [POINTER_W-1:0] pointer_t;

  // Local configuration
  logic       [          PRE_W-1:0]             pre_q;
  logic       [         GATE_W-1:0]             short_q;
  logic       [  TAIL_OFFSET_W-1:0]             tail_start_q;
  logic       [         GATE_W-1:0]             long_q;
  logic       [  TAIL_WINDOW_W-1:0]             tail_window_q;
  logic       [         GATE_W-1:0]             gate_q;
  logic                                         short_is_gate_q;
  logic       [         GATE_W-1:0]             tail_len_q;
  logic       [      DL_ADDR_W-1:0]             short_end_q;
  logic       [      DL_ADDR_W-1:0]             tail_before_q;
  logic       [      DL_ADDR_W-1:0]             long_end_q;
  slk_tick_t                                    close_limit_q;
  logic       [           GATE_W:0]             tail_difference;

  // Delay line write
  logic       [       PREFIX_W-1:0]             prefix_q;
  logic       [    BAD_COUNT_W-1:0]             bad_count_q;
  logic                                         word_valid_q;
  slk_tick_t                                    word_tick_q;
  logic       [          BANKS-1:0]             bank_writing;

  // Event slots
  logic       [          SLOTS-1:0]             slot_valid_q;
  slk_tick_t  [          SLOTS-1:0]             slot_start_q;
  logic       [          SLOTS-1:0][FRAC_W-1:0] slot_fraction_q;
  logic       [          SLOTS-1:0][BASE_W-1:0] slot_baseline_q;
  logic       [          SLOTS-1:0]             slot_settled_q;
  logic       [          SLOTS-1:0]             slot_fault_q;
  logic       [          SLOTS-1:0]             slot_after_loss_q;
  logic       [          SLOTS-1:0]             slot_pileup_q;
  logic       [          SLOTS-1:0]             slot_second_q;
  logic       [          SLOTS-1:0]             slot_riding_q;
  pointer_t                                     write_pointer_q;
  pointer_t                                     close_pointer_q;
  pointer_t                                     read_pointer_q;
  pointer_t                                     held;
  slot_t                                        write_slot;
  slot_t                                        close_slot;
  slot_t                                        read_slot;

  // Trigger intake
  logic                                         accept;
  slk_tick_t                                    new_start;
  logic                                         loss_pending_q;
  slk_tick_t                                    previous_onset_q;
  logic                                         previous_valid_q;
  slk_tick_t                                    previous_age;
  logic                                         trigger_q;
  logic                                         accepted_q;
  slot_t                                        accepted_slot_q;
  slk_tick_t                                    accepted_start_q;
  slk_tick_t                                    riding_distance_q;
  logic                                         previous_valid_at_trigger_q;
  slk_tick_t                                    previous_onset_at_trigger_q;
  slk_tick_t  [          SLOTS-1:0]             trigger_offset_q;
  logic       [          SLOTS-1:0]             trigger_compare_q;
  logic       [          SLOTS-1:0]             trigger_hit;
  logic                                         riding_hit;
  logic                                         previous_check_q;
  slot_t                                        previous_slot_q;
  slk_tick_t                                    previous_offset_q;
  logic                                         previous_hit;

  // Marks
  logic                                         mark_q;
  slk_tick_t                                    mark_onset_q;
  logic                                         mark_compare_q;
  slk_tick_t  [          SLOTS-1:0]             mark_offset_q;
  logic       [          SLOTS-1:0]             mark_slots_q;
  logic       [          SLOTS-1:0]             mark_hit;
  logic                                         history_hit;
  slot_t                                        history_slot;

  // Warm-up history clear
  logic                                         warmup_q;
  logic                                         warmup_start;
  logic       [HISTORY_CLEAR_W-1:0]             history_clear_count_q;
  logic                                         history_clear;

  // Close and output
  logic                                         candidate_q;
  slk_tick_t                                    candidate_distance_q;
  logic                                         engine_start;
  logic                                         engine_busy;
  logic                                         engine_done;
  logic                                         engine_take;
  slot_t                                        engine_slot_q;
  logic                                         read_valid;
  logic                                         read_bank;
  logic       [ BANK_ADDRESS_W-1:0]             read_address;
  slk_sum_t                                     short_sum;
  slk_sum_t                                     tail_sum;
  slk_sum_t                                     total_sum;
  logic                                         short_saturated;
  logic                                         tail_saturated;
  logic                                         total_saturated;
  logic                                         bad_sample;
  logic                                         out_valid_q;
  slk_event_t                                   out_payload_q;
  logic       [         FLAG_W-1:0]             out_flags;
  logic                                         release_slot;

  // Follow the active configuration. A copy is made only while the channel
  // holds nothing and no trigger is on its way, so no event sees a change.
  always_ff @(posedge clk) begin
    pre_q <= pre;
    short_q <= short_len;
    tail_start_q <= tail_start;
    long_q <= long_len;
    tail_window_q <= tail_window;
  end

  assign tail_difference = {1'b0, long_q} - (GATE_W + 1)'(tail_start_q);

  always_ff @(posedge clk) begin
    short_is_gate_q <= short_q >= long_q;
    gate_q <= (short_q >= long_q) ? short_q : long_q;
    tail_len_q <= tail_difference[GATE_W] ? '0 : tail_difference[GATE_W-1:0];
    short_end_q <= short_q - 1'b1;
    tail_before_q <= DL_ADDR_W'(tail_start_q) - 1'b1;
    long_end_q <= long_q - 1'b1;
    close_limit_q <= slk_tick_t'(gate_q) + slk_tick_t'(L_LOOK - 2);
  end

  // Prefix sums of samples and bad samples. The sums pause while the beats stop,
  // which no gate can see, so they are not cleared when the channel restarts.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefix_q <= '0;
      bad_count_q <= '0;
      word_valid_q <= 1'b0;
      word_tick_q <= '0;
    end else begin
      word_valid_q <= samples.valid;
      if (samples.valid) begin
        prefix_q <= prefix_q + PREFIX_W'(samples.sample);
        bad_count_q <= bad_count_q + BAD_COUNT_W'(samples.bad);
        word_tick_q <= samples.tick;
      end
    end
  end

  // Write each word one clock after its sample, even ticks to bank 0
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_writing[bank] = word_valid_q && word_tick_q[0] == bank[0];
      ram_write[bank] = bank_writing[bank];
      ram_enable[bank] = bank_writing[bank] || (read_valid && read_bank == bank[0]);
      ram_address[bank] = bank_writing[bank] ? word_tick_q[DL_ADDR_W-1:1] : read_address;
      ram_write_data[bank] = {bad_count_q, prefix_q};
    end
  end

  // Queue pointers
  assign write_slot = write_pointer_q[SLOT_W-1:0];
  assign close_slot = close_pointer_q[SLOT_W-1:0];
  assign read_slot = read_pointer_q[SLOT_W-1:0];
  assign held = write_pointer_q - read_pointer_q;
  assign queue_full = held == pointer_t'(SLOTS);
  assign empty = held == '0 && !trigger.valid;

  // Open an event or lose the trigger
  assign accept = trigger.valid && !queue_full;
  assign lost = trigger.valid && queue_full;
  assign new_start = trigger.sample_tick - slk_tick_t'(pre_q);
  assign release_slot = out_valid_q && events.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      slot_valid_q <= '0;
      loss_pending_q <= 1'b0;
    end else begin
      if (accept) begin
        write_pointer_q <= write_pointer_q + 1'b1;
        slot_valid_q[write_slot] <= 1'b1;
      end
      if (release_slot) begin
        read_pointer_q <= read_pointer_q + 1'b1;
        slot_valid_q[read_slot] <= 1'b0;
      end
      if (lost) begin
        loss_pending_q <= 1'b1;
      end else if (accept) begin
        loss_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      slot_start_q[write_slot] <= new_start;
      slot_fraction_q[write_slot] <= trigger.fraction;
      slot_baseline_q[write_slot] <= trigger.baseline;
      slot_settled_q[write_slot] <= trigger.settled;
      slot_fault_q[write_slot] <= trigger.fault;
      slot_after_loss_q[write_slot] <= loss_pending_q;
    end
  end

  // Latest trigger onset of the channel, lost ones included. Triggers are at
  // least HOLDOFF + 2 = 18 samples apart and PRE is at most 32, so only the
  // latest one before an event opens can fall in its gate. It is dropped once
  // it is 2^14 samples old, so that tick wrap never matches an old onset.
  assign previous_age = samples.tick - previous_onset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      previous_valid_q <= 1'b0;
      previous_onset_q <= '0;
    end else if (trigger.valid) begin
      previous_valid_q <= 1'b1;
      previous_onset_q <= trigger.onset;
    end else if (history_clear || previous_age >= slk_tick_t'(1 << TRIGGER_AGE_W)) begin
      previous_valid_q <= 1'b0;
    end
  end

  // Register the trigger against every held slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trigger_q <= 1'b0;
      accepted_q <= 1'b0;
      previous_check_q <= 1'b0;
    end else begin
      trigger_q <= trigger.valid;
      accepted_q <= accept;
      previous_check_q <= accepted_q && previous_valid_at_trigger_q;
    end
  end

  always_ff @(posedge clk) begin
    accepted_slot_q <= write_slot;
    accepted_start_q <= new_start;
    riding_distance_q <= trigger.onset - previous_onset_q;
    previous_valid_at_trigger_q <= previous_valid_q;
    previous_onset_at_trigger_q <= previous_onset_q;
    trigger_compare_q <= slot_valid_q;
    for (int slot = 0; slot < SLOTS; slot++) begin
      trigger_offset_q[slot] <= trigger.onset - slot_start_q[slot];
    end
    previous_slot_q   <= accepted_slot_q;
    previous_offset_q <= previous_onset_at_trigger_q - accepted_start_q;
  end

  // Compare onsets with the total gate
  function automatic logic in_gate(input slk_tick_t offset, input logic [GATE_W-1:0] length);
    return offset[TICK_W-1:GATE_W] == '0 && offset[GATE_W-1:0] < length;
  endfunction

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      trigger_hit[slot] = trigger_q && trigger_compare_q[slot] && slot_valid_q[slot] &&
          in_gate(trigger_offset_q[slot], long_q);
    end
  end

  assign riding_hit = accepted_q && previous_valid_at_trigger_q && tail_window_q != '0
      && riding_distance_q <= slk_tick_t'(tail_window_q);
  assign previous_hit = previous_check_q && in_gate(previous_offset_q, long_q);

  // Register each mark against every held slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_q <= 1'b0;
      mark_compare_q <= 1'b0;
    end else begin
      mark_q <= mark.valid;
      mark_compare_q <= mark_q;
    end
  end

  always_ff @(posedge clk) begin
    mark_onset_q <= mark.onset;
    mark_slots_q <= slot_valid_q;
    for (int slot = 0; slot < SLOTS; slot++) begin
      mark_offset_q[slot] <= mark_onset_q - slot_start_q[slot];
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      mark_hit[slot] = mark_compare_q && mark_slots_q[slot] && slot_valid_q[slot] &&
          in_gate(mark_offset_q[slot], long_q);
    end
  end

  // Marks that arrived before an event opened
  slk_mark_history #(
      .SLOT_W(SLOT_W),
      .HISTORY_W(MARK_HISTORY_W)
  ) u_mark_history (
      .clk(clk),
      .rst_n(rst_n),
      .beat_valid(samples.valid),
      .beat_tick(samples.tick),
      .clear(history_clear),
      .mark_valid(mark.valid),
      .mark_onset(mark.onset[MARK_HISTORY_W-1:0]),
      .lookup_valid(accepted_q),
      .lookup_start(accepted_start_q),
      .lookup_length(long_q),
      .lookup_slot(accepted_slot_q),
      .hit_valid(history_hit),
      .hit_slot(history_slot)
  );

  // Gather the flags of every slot
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (accept && write_slot == slot_t'(slot)) begin
        slot_pileup_q[slot] <= 1'b0;
        slot_second_q[slot] <= 1'b0;
        slot_riding_q[slot] <= 1'b0;
      end else begin
        if (mark_hit[slot] || (history_hit && history_slot == slot_t'(slot))) begin
          slot_pileup_q[slot] <= 1'b1;
        end
        if (trigger_hit[slot] || (previous_hit && previous_slot_q == slot_t'(slot))) begin
          slot_second_q[slot] <= 1'b1;
        end
        if (riding_hit && accepted_slot_q == slot_t'(slot)) begin
          slot_riding_q[slot] <= 1'b1;
        end
      end
    end
  end

  // Clear the history some clocks into each warm-up
  assign warmup_start  = samples.valid && samples.warmup && (!warmup_q || samples.applied);
  assign history_clear = history_clear_count_q == HISTORY_CLEAR_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      warmup_q <= 1'b0;
      history_clear_count_q <= '0;
    end else begin
      if (samples.valid) begin
        warmup_q <= samples.warmup;
      end
      if (warmup_start) begin
        history_clear_count_q <= HISTORY_CLEAR_DELAY;
      end else if (history_clear_count_q != '0) begin
        history_clear_count_q <= history_clear_count_q - 1'b1;
      end
    end
  end

  // Find the next event whose gates are complete
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      candidate_q <= 1'b0;
    end else begin
      candidate_q <= close_pointer_q != write_pointer_q && !engine_start;
    end
  end

  always_ff @(posedge clk) begin
    candidate_distance_q <= word_tick_q - slot_start_q[close_slot];
  end

  assign engine_start = !engine_busy && candidate_q && candidate_distance_q >= close_limit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_pointer_q <= '0;
    end else if (engine_start) begin
      close_pointer_q <= close_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_start) begin
      engine_slot_q <= close_slot;
    end
  end

  slk_gate_sums u_gate_sums (
      .clk(clk),
      .rst_n(rst_n),
      .start(engine_start),
      .gate_start(slot_start_q[close_slot][DL_ADDR_W-1:0]),
      .baseline(slot_baseline_q[close_slot]),
      .short_len(short_q),
      .short_end(short_end_q),
      .tail_before(tail_before_q),
      .long_end(long_end_q),
      .long_len(long_q),
      .tail_len(tail_len_q),
      .short_is_gate(short_is_gate_q),
      .bank_writing(bank_writing),
      .read_valid(read_valid),
      .read_bank(read_bank),
      .read_address(read_address),
      .read_data(ram_read_data),
      .busy(engine_busy),
      .done(engine_done),
      .take(engine_take),
      .short_sum(short_sum),
      .tail_sum(tail_sum),
      .total_sum(total_sum),
      .short_saturated(short_saturated),
      .tail_saturated(tail_saturated),
      .total_saturated(total_saturated),
      .bad_sample(bad_sample)
  );

  // Assemble the flags
  always_comb begin
    out_flags = '0;
    out_flags[FLAG_PILEUP] = slot_pileup_q[engine_slot_q];
    out_flags[FLAG_SECOND_TRIGGER] = slot_second_q[engine_slot_q];
    out_flags[FLAG_RIDING] = slot_riding_q[engine_slot_q];
    out_flags[FLAG_BAD_SAMPLE] = bad_sample;
    out_flags[FLAG_BASELINE_UNSETTLED] = !slot_settled_q[engine_slot_q];
    out_flags[FLAG_SAT_SHORT] = short_saturated;
    out_flags[FLAG_SAT_TAIL] = tail_saturated;
    out_flags[FLAG_SAT_TOTAL] = total_saturated;
    out_flags[FLAG_CHANNEL_FAULT] = slot_fault_q[engine_slot_q];
    out_flags[FLAG_AFTER_LOSS] = slot_after_loss_q[engine_slot_q];
  end

  // Output register, the event stays held until the processor takes it
  assign engine_take = engine_done && (!out_valid_q || events.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (engine_take) begin
      out_valid_q <= 1'b1;
    end else if (events.ready) begin
      out_valid_q <= 1'b0;
    end
  end

  // Take the stamp tick back from the gate start. PRE changes only while the channel holds
  // nothing, so the sum gives the trigger's sample tick.
  always_ff @(posedge clk) begin
    if (engine_take) begin
      out_payload_q.stamp.tick <= slot_start_q[engine_slot_q] + slk_tick_t'(pre_q);
      out_payload_q.stamp.frac <= slot_fraction_q[engine_slot_q];
      out_payload_q.short_sum <= short_sum;
      out_payload_q.tail_sum <= tail_sum;
      out_payload_q.total_sum <= total_sum;
      out_payload_q.flags <= out_flags;
    end
  end

  assign events.valid   = out_valid_q;
  assign events.payload = out_payload_q;

endmodule
