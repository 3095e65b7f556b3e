// Analyzer history and engines formal harness

module slk_analyzer_engines_formal
  import slk_analyzer_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter bit USE_GATES = 1'b1,
    parameter bit USE_ROSSI = 1'b1,
    parameter bit CHECK_DATA = 1'b1,
    parameter bit CHECK_GATES = 1'b1,
    parameter bit CHECK_ROSSI = 1'b1,
    parameter bit CHECK_COVER = 1'b0
) (
    input logic                                    clk,
    input logic                                    enable,
    input logic                                    candidate,
    input slk_history_entry_t                      candidate_entry,
    input logic                                    upstream_loss,
    input slk_analyzer_config_t                    config_value,
    input logic                 [READER_COUNT-1:0] free_ready,
    input logic                                    ra_ready,
    input logic                                    a_ready,
    input logic                                    rossi_ready
);

  localparam int unsigned ADDRESS_W = $clog2(DEPTH);
  localparam int unsigned SHADOW_W = ADDRESS_W + 1;
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam int unsigned TALLY_W = 8;
  localparam int unsigned HITS_W = $clog2(ROSSI_WINDOW + 1);
  localparam int unsigned BUFFERED_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned SLOT_W = $clog2(PREFETCH_DEPTH);

  typedef logic [TALLY_W-1:0] tally_t;
  typedef logic [HITS_W-1:0] hits_t;

  // Count the set bits of a hit mask
  function automatic hits_t count_hits(input logic [ROSSI_WINDOW-1:0] mask);
    hits_t total;
    total = '0;
    for (int slot = 0; slot < ROSSI_WINDOW; slot++) begin
      total += hits_t'(mask[slot]);
    end
    return total;
  endfunction

  // Reset in the first clock only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Units
  slk_analyzer_control_if control ();
  slk_analyzer_event_if events ();
  slk_analyzer_read_if gate_trigger ();
  slk_analyzer_read_if ra_enter ();
  slk_analyzer_read_if ra_leave ();
  slk_analyzer_read_if a_enter ();
  slk_analyzer_read_if a_leave ();
  slk_analyzer_read_if rossi_trigger ();
  slk_analyzer_increment_if increment_ra ();
  slk_analyzer_increment_if increment_a ();
  slk_analyzer_increment_if increment_rossi ();

  slk_analyzer_history #(
      .DEPTH(DEPTH)
  ) u_history (
      .clk(clk),
      .rst_n(rst_n),
      .control(control.history),
      .events(events.sink),
      .gate_trigger(gate_trigger.history),
      .ra_enter(ra_enter.history),
      .ra_leave(ra_leave.history),
      .a_enter(a_enter.history),
      .a_leave(a_leave.history),
      .rossi_trigger(rossi_trigger.history)
  );

  if (USE_GATES) begin : gen_gates
    slk_analyzer_gates #(
        .DEPTH(DEPTH)
    ) u_gates (
        .clk(clk),
        .rst_n(rst_n),
        .control(control.gates),
        .trigger(gate_trigger.reader),
        .ra_enter(ra_enter.reader),
        .ra_leave(ra_leave.reader),
        .a_enter(a_enter.reader),
        .a_leave(a_leave.reader),
        .ra(increment_ra.source),
        .a(increment_a.source)
    );
  end else begin : gen_gate_readers
    always_comb begin
      gate_trigger.ready = free_ready[READER_GATE_TRIGGER];
      ra_enter.ready = free_ready[READER_RA_ENTER];
      ra_leave.ready = free_ready[READER_RA_LEAVE];
      a_enter.ready = free_ready[READER_A_ENTER];
      a_leave.ready = free_ready[READER_A_LEAVE];
      increment_ra.valid = 1'b0;
      increment_ra.bin = '0;
      increment_a.valid = 1'b0;
      increment_a.bin = '0;
      control.gate_done = 1'b0;
      control.gate_result = '0;
    end
  end

  if (USE_ROSSI) begin : gen_rossi
    slk_analyzer_rossi u_rossi (
        .clk(clk),
        .rst_n(rst_n),
        .control(control.rossi),
        .trigger(rossi_trigger.reader),
        .rossi(increment_rossi.source)
    );
  end else begin : gen_rossi_reader
    always_comb begin
      rossi_trigger.ready = free_ready[READER_ROSSI_TRIGGER];
      increment_rossi.valid = 1'b0;
      increment_rossi.bin = '0;
      control.rossi_pair = 1'b0;
      control.rossi_truncated = 1'b0;
      control.rossi_done = 1'b0;
    end
  end

  // Histograms take an increment whenever no host read holds them
  always_comb begin
    increment_ra.ready = ra_ready;
    increment_a.ready = a_ready;
    increment_rossi.ready = rossi_ready;
  end

  // Input unit: store unless full, strobe the store and the loss a clock later
  slk_input_strobe_t strobe_q;
  logic              lost_q;
  logic              write;

  always_comb begin
    events.valid = candidate && !events.full;
    events.entry = candidate_entry;
    write = enable && events.valid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strobe_q <= '0;
      lost_q   <= 1'b0;
    end else begin
      strobe_q <= '0;
      strobe_q.stored <= write;
      lost_q <= enable && (upstream_loss || (candidate && events.full));
    end
  end

  always_comb begin
    control.enable = enable;
    control.running = 1'b0;
    control.config_active = config_value;
    control.input_strobe = strobe_q;
    control.lost = lost_q;
    control.warm = 1'b0;
    control.input_busy = 1'b0;
  end

  // Gather the readers
  logic               [READER_COUNT-1:0] read_valid;
  logic               [READER_COUNT-1:0] read_ready;
  slk_history_entry_t [READER_COUNT-1:0] read_entry;
  slk_history_ptr_t   [READER_COUNT-1:0] read_index;
  logic               [READER_COUNT-1:0] pop;

  always_comb begin
    read_valid[READER_GATE_TRIGGER] = gate_trigger.valid;
    read_ready[READER_GATE_TRIGGER] = gate_trigger.ready;
    read_entry[READER_GATE_TRIGGER] = gate_trigger.entry;
    read_index[READER_GATE_TRIGGER] = gate_trigger.index;
    read_valid[READER_RA_ENTER] = ra_enter.valid;
    read_ready[READER_RA_ENTER] = ra_enter.ready;
    read_entry[READER_RA_ENTER] = ra_enter.entry;
    read_index[READER_RA_ENTER] = ra_enter.index;
    read_valid[READER_RA_LEAVE] = ra_leave.valid;
    read_ready[READER_RA_LEAVE] = ra_leave.ready;
    read_entry[READER_RA_LEAVE] = ra_leave.entry;
    read_index[READER_RA_LEAVE] = ra_leave.index;
    read_valid[READER_A_ENTER] = a_enter.valid;
    read_ready[READER_A_ENTER] = a_enter.ready;
    read_entry[READER_A_ENTER] = a_enter.entry;
    read_index[READER_A_ENTER] = a_enter.index;
    read_valid[READER_A_LEAVE] = a_leave.valid;
    read_ready[READER_A_LEAVE] = a_leave.ready;
    read_entry[READER_A_LEAVE] = a_leave.entry;
    read_index[READER_A_LEAVE] = a_leave.index;
    read_valid[READER_ROSSI_TRIGGER] = rossi_trigger.valid;
    read_ready[READER_ROSSI_TRIGGER] = rossi_trigger.ready;
    read_entry[READER_ROSSI_TRIGGER] = rossi_trigger.entry;
    read_index[READER_ROSSI_TRIGGER] = rossi_trigger.index;
    pop = read_valid & read_ready;
  end

  // Tally writes and pops, and keep the last two histories written
  logic                                  enabled_q;
  slk_history_ptr_t                      writes_q;
  slk_history_ptr_t   [READER_COUNT-1:0] pops_q;
  logic               [      FILL_W-1:0] filled_q;
  slk_history_entry_t [     2*DEPTH-1:0] shadow_q;

  always_ff @(posedge clk) begin
    enabled_q <= rst_n && enable;
    if (!rst_n || !enable) begin
      writes_q <= '0;
      pops_q   <= '0;
      filled_q <= '0;
    end else begin
      if (write) begin
        writes_q <= writes_q + HISTORY_PTR_W'(1);
        if (filled_q != FILL_W'(DEPTH)) filled_q <= filled_q + FILL_W'(1);
      end
      for (int reader = 0; reader < READER_COUNT; reader++) begin
        if (pop[reader]) pops_q[reader] <= pops_q[reader] + HISTORY_PTR_W'(1);
      end
    end
    if (write) shadow_q[writes_q[SHADOW_W-1:0]] <= candidate_entry;
  end

  // Look into the history
  slk_history_ptr_t                                          write_ptr;
  slk_history_ptr_t   [READER_COUNT-1:0]                     pop_ptr;
  slk_history_ptr_t   [READER_COUNT-1:0]                     fetch_ptr;
  slk_history_ptr_t   [READER_COUNT-1:0]                     backlog;
  logic               [READER_COUNT-1:0][    BUFFERED_W-1:0] buffered;
  logic               [READER_COUNT-1:0][        SLOT_W-1:0] head;
  logic               [READER_COUNT-1:0][        SLOT_W-1:0] tail;
  logic               [READER_COUNT-1:0]                     returning;
  slk_history_entry_t [READER_COUNT-1:0][PREFETCH_DEPTH-1:0] slot;
  slk_history_entry_t [       DEPTH-1:0]                     memory;
  slk_history_entry_t                                        ram_read_data;

  always_comb begin
    write_ptr = u_history.write_ptr_q;
    for (int reader = 0; reader < READER_COUNT; reader++) begin
      pop_ptr[reader] = u_history.pop_ptr_q[reader];
      fetch_ptr[reader] = u_history.fetch_ptr_q[reader];
      backlog[reader] = u_history.backlog_q[reader];
      buffered[reader] = u_history.buffered_q[reader];
      head[reader] = u_history.head_q[reader];
      tail[reader] = u_history.tail_q[reader];
      returning[reader] = u_history.return_q[reader];
      slot[reader] = u_history.slot_q[reader];
    end
    for (int address = 0; address < DEPTH; address++) begin
      memory[address] = u_history.u_ram.memory[address];
    end
    ram_read_data = u_history.u_ram.read_data;
  end

  // Readers stay between the oldest needed entry and the write position
  always_comb begin
    if (rst_n && enable) begin
      assert (writes_q == write_ptr);
      for (int reader = 0; reader < READER_COUNT; reader++) begin
        slk_history_ptr_t written;
        slk_history_ptr_t reserved;
        written  = write_ptr - pop_ptr[reader];
        reserved = fetch_ptr[reader] - pop_ptr[reader];

        // Never past the write position, never more than a history behind
        assert (written <= HISTORY_PTR_W'(DEPTH));
        assert (reserved <= written);

        // A write never lands on an entry a reader still needs
        assert (!write || written < HISTORY_PTR_W'(DEPTH));
        assert (backlog[reader] == written);

        // Prefetch bookkeeping
        assert ({1'b0, buffered[reader]} + (BUFFERED_W + 1)'(returning[reader])
            <= (BUFFERED_W + 1)'(PREFETCH_DEPTH));
        assert (reserved == HISTORY_PTR_W'(buffered[reader]) + HISTORY_PTR_W'(returning[reader]));
        assert (!returning[reader] || reserved != '0);
        assert (tail[reader] == head[reader] + SLOT_W'(buffered[reader]));

        // Each entry popped once, in index order, and only once written
        assert (pops_q[reader] == pop_ptr[reader]);
        assert (!read_valid[reader] || read_index[reader] == pops_q[reader]);
        assert (!pop[reader] || written != '0);
      end
    end
  end

  // Positions start over after a disabled clock
  always_comb begin
    if (rst_n && !enabled_q) begin
      assert (write_ptr == '0 && filled_q == '0);
      for (int reader = 0; reader < READER_COUNT; reader++) begin
        assert (pop_ptr[reader] == '0 && fetch_ptr[reader] == '0 && buffered[reader] == '0);
        assert (!returning[reader]);
      end
    end
  end

  always_comb begin
    if (rst_n && !enable) begin
      assert (read_valid == '0 && !events.full);
    end
  end

  // Every entry popped is the one written at its index
  if (CHECK_DATA) begin : gen_data
    always_comb begin
      if (rst_n && enable) begin
        for (int reader = 0; reader < READER_COUNT; reader++) begin
          assert (!pop[reader] || read_entry[reader] == shadow_q[read_index[reader][SHADOW_W-1:0]]);
        end
      end
    end

    // The RAM, the read in flight and the prefetch slots hold the written entries
    always_comb begin
      if (rst_n && enable) begin
        assert (filled_q <= FILL_W'(DEPTH));
        for (int reader = 0; reader < READER_COUNT; reader++) begin
          slk_history_ptr_t written;
          written = write_ptr - pop_ptr[reader];
          assert (written <= HISTORY_PTR_W'(filled_q));
          for (int entry = 0; entry < PREFETCH_DEPTH; entry++) begin
            slk_history_ptr_t index;
            index = pop_ptr[reader] + HISTORY_PTR_W'(entry);
            assert (
              BUFFERED_W'(entry) >= buffered[reader]
              || slot[reader][head[reader] + SLOT_W'(entry)] == shadow_q[index[SHADOW_W-1:0]]);
          end
          if (returning[reader]) begin
            slk_history_ptr_t index;
            index = fetch_ptr[reader] - HISTORY_PTR_W'(1);
            assert (ram_read_data == shadow_q[index[SHADOW_W-1:0]]);
          end
        end
        for (int age = 0; age < DEPTH; age++) begin
          slk_history_ptr_t index;
          index = write_ptr - HISTORY_PTR_W'(age + 1);
          assert (
            FILL_W'(age) >= filled_q
            || memory[index[ADDRESS_W-1:0]] == shadow_q[index[SHADOW_W-1:0]]);
        end
      end
    end
  end

  // Gate engine: taps, triggers and results
  if (USE_GATES && CHECK_GATES) begin : gen_check_gates
    localparam int unsigned TAP_RA_ENTER = 0;
    localparam int unsigned TAP_RA_LEAVE = 1;
    localparam int unsigned TAP_A_ENTER = 2;
    localparam int unsigned TAP_A_LEAVE = 3;

    logic             [TAP_COUNT-1:0] tap_pop;
    slk_history_ptr_t [TAP_COUNT-1:0] tap_pops;
    slk_history_ptr_t [TAP_COUNT-1:0] position;
    slk_history_ptr_t                 tap_write_gap;
    logic                             current_valid;
    slk_history_ptr_t                 current_index;
    slk_history_ptr_t                 next_trigger;
    logic                             current_counted;
    logic                             result_counted;
    logic                             ra_held;
    logic                             a_held;
    logic                             release_pending;
    slk_history_ptr_t                 release_index;
    logic                             ra_fire;
    logic                             a_fire;
    logic                             trigger_pop;
    tally_t                           counted_taken_q;
    tally_t                           ra_taken_q;
    tally_t                           a_taken_q;
    tally_t                           done_q;

    always_comb begin
      tap_pop[TAP_RA_ENTER] = pop[READER_RA_ENTER];
      tap_pop[TAP_RA_LEAVE] = pop[READER_RA_LEAVE];
      tap_pop[TAP_A_ENTER] = pop[READER_A_ENTER];
      tap_pop[TAP_A_LEAVE] = pop[READER_A_LEAVE];
      tap_pops[TAP_RA_ENTER] = pops_q[READER_RA_ENTER];
      tap_pops[TAP_RA_LEAVE] = pops_q[READER_RA_LEAVE];
      tap_pops[TAP_A_ENTER] = pops_q[READER_A_ENTER];
      tap_pops[TAP_A_LEAVE] = pops_q[READER_A_LEAVE];
      position = gen_gates.u_gates.position_q;
      current_valid = gen_gates.u_gates.current_valid_q;
      current_index = gen_gates.u_gates.current_index_q;
      next_trigger = gen_gates.u_gates.next_trigger_q;
      current_counted = current_valid && gen_gates.u_gates.current_counted_q;
      result_counted = gen_gates.u_gates.result_valid_q && gen_gates.u_gates.result_counted_q;
      ra_held = result_counted && gen_gates.u_gates.ra_taken_q;
      a_held = result_counted && gen_gates.u_gates.a_taken_q;
      release_pending = gen_gates.u_gates.release_pending_q;
      release_index = gen_gates.u_gates.release_index_q;
      ra_fire = increment_ra.valid && increment_ra.ready;
      a_fire = increment_a.valid && increment_a.ready;
      trigger_pop = pop[READER_GATE_TRIGGER];
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !enable) begin
        counted_taken_q <= '0;
        ra_taken_q <= '0;
        a_taken_q <= '0;
        done_q <= '0;
      end else begin
        counted_taken_q <= counted_taken_q
            + TALLY_W'(trigger_pop && read_entry[READER_GATE_TRIGGER].counted);
        ra_taken_q <= ra_taken_q + TALLY_W'(ra_fire);
        a_taken_q <= a_taken_q + TALLY_W'(a_fire);
        done_q <= done_q + TALLY_W'(control.gate_done);
      end
    end

    always_comb begin
      if (rst_n && enable) begin
        // The trigger reader and the engine agree on the next trigger
        assert (next_trigger == pop_ptr[READER_GATE_TRIGGER]);
        assert (!current_valid || current_index + HISTORY_PTR_W'(1) == next_trigger);

        // Taps step in index order, never beyond the trigger
        for (int tap = 0; tap < TAP_COUNT; tap++) begin
          assert (position[tap] == tap_pops[tap]);
          assert (next_trigger - position[tap] <= HISTORY_PTR_W'(DEPTH));
          assert (!current_valid || !slk_ptr_before(current_index, position[tap]));
          assert (!tap_pop[tap] || (current_valid ? position[tap] != current_index
              : gen_gates.u_gates.releasing && slk_ptr_before(
              position[tap], release_index
          )));
        end

        // Releases point between the trigger reader and the write position
        assert (gen_gates.u_gates.stored_count_q + HISTORY_PTR_W'(strobe_q.stored) == write_ptr);
        assert (!release_pending || (!slk_ptr_before(
            release_index, next_trigger
        ) && !slk_ptr_before(
            write_ptr, release_index
        )));

        // Offers only for counted results
        assert (!(increment_ra.valid || increment_a.valid) || result_counted);

        // Every counted trigger is in the engine, waiting for its histograms or done
        assert (counted_taken_q - done_q == TALLY_W'(current_counted) + TALLY_W'(result_counted)
            + TALLY_W'(control.gate_done));

        // One increment of each histogram per result
        assert (ra_taken_q - done_q == TALLY_W'(ra_held) + TALLY_W'(control.gate_done));
        assert (a_taken_q - done_q == TALLY_W'(a_held) + TALLY_W'(control.gate_done));
        assert (!control.gate_done || (ra_taken_q == done_q + TALLY_W'(1)
            && a_taken_q == done_q + TALLY_W'(1)));
      end
    end
  end

  // Rossi engine: triggers and hits
  if (USE_ROSSI && CHECK_ROSSI) begin : gen_check_rossi
    logic   trigger_pop;
    logic   fire;
    logic   stage_counted;
    logic   hits_counted;
    hits_t  hits_total_q;
    hits_t  fires_q;
    hits_t  finished_total_q;
    hits_t  pair_strobes_q;
    logic   fire_q;
    tally_t counted_taken_q;
    tally_t done_q;

    always_comb begin
      trigger_pop = pop[READER_ROSSI_TRIGGER];
      fire = increment_rossi.valid && increment_rossi.ready;
      stage_counted = gen_rossi.u_rossi.trigger_valid_q && gen_rossi.u_rossi.trigger_counted_q;
      hits_counted = gen_rossi.u_rossi.hits_valid_q && gen_rossi.u_rossi.hits_counted_q;
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !enable) begin
        counted_taken_q <= '0;
        done_q <= '0;
        fires_q <= '0;
        pair_strobes_q <= '0;
        fire_q <= 1'b0;
      end else begin
        counted_taken_q <= counted_taken_q
            + TALLY_W'(trigger_pop && read_entry[READER_ROSSI_TRIGGER].counted);
        done_q <= done_q + TALLY_W'(control.rossi_done);
        fire_q <= fire;
        if (gen_rossi.u_rossi.advance) begin
          fires_q <= '0;
        end else begin
          fires_q <= fires_q + hits_t'(fire);
        end
        if (control.rossi_done) begin
          pair_strobes_q <= '0;
        end else begin
          pair_strobes_q <= pair_strobes_q + hits_t'(control.rossi_pair);
        end
      end
      if (gen_rossi.u_rossi.advance) begin
        hits_total_q <= count_hits(gen_rossi.u_rossi.hit_d);
      end
      if (gen_rossi.u_rossi.hits_finish) begin
        finished_total_q <= hits_total_q;
      end
    end

    always_comb begin
      if (rst_n && enable) begin
        // Hits only for counted triggers, one pair strobe per hit taken
        assert (!increment_rossi.valid || hits_counted);
        assert (control.rossi_pair == fire_q);

        // Every counted trigger is staged, sending its hits or done
        assert (counted_taken_q - done_q == TALLY_W'(stage_counted) + TALLY_W'(hits_counted)
            + TALLY_W'(control.rossi_done));

        // A done follows exactly the hits of its trigger
        assert (!hits_counted || fires_q + count_hits(gen_rossi.u_rossi.hit_q) == hits_total_q);
        assert (control.rossi_done || pair_strobes_q + hits_t'(control.rossi_pair)
            == (hits_counted ? fires_q : '0));
        assert (!control.rossi_done || pair_strobes_q + hits_t'(control.rossi_pair)
            == finished_total_q);
      end
    end
  end

  // Reach the cases the proofs are about
  if (CHECK_COVER) begin : gen_cover
    always_comb begin
      cover (rst_n && enable && candidate && events.full);
      cover (rst_n && enable && write && backlog[READER_GATE_TRIGGER] == HISTORY_PTR_W'(DEPTH - 1));
      cover (rst_n && enable && write_ptr == HISTORY_PTR_W'(DEPTH + 1)
          && pop_ptr[READER_ROSSI_TRIGGER] == HISTORY_PTR_W'(DEPTH));
    end
    if (USE_GATES) begin : gen_cover_gates
      always_comb begin
        cover (rst_n && enable && gen_gates.u_gates.releasing && pop[READER_A_LEAVE]);
        cover (rst_n && enable && control.gate_done && control.gate_result.ra != '0
            && control.gate_result.a != '0);
        cover (rst_n && enable && increment_ra.valid && increment_ra.ready
            && gen_gates.u_gates.a_taken_q);
      end
    end
    if (USE_ROSSI) begin : gen_cover_rossi
      always_comb begin
        cover (rst_n && enable && control.rossi_done
            && gen_check_rossi.finished_total_q >= hits_t'(2));
      end
    end
  end

endmodule
