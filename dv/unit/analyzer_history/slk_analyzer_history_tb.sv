// Event history unit testbench

`timescale 1ns / 1ps

module slk_analyzer_history_tb;
  import slk_analyzer_pkg::*;

  localparam int unsigned RESET_CLOCKS = 4;
  localparam int unsigned MIN_WRITE_SPACING = 2;
  localparam int unsigned STARVE_LIMIT = 16;
  localparam int unsigned RING_W = HISTORY_PTR_W;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam int unsigned ACCESSES_PER_EVENT = 7;
  localparam int unsigned RATE_SETTLE = 12000;
  localparam int unsigned RATE_CLOCKS = 42000;
  localparam int unsigned RATE_FULL_WINDOW = 100;
  localparam int unsigned RATE_IN_FLIGHT = READER_COUNT * (PREFETCH_DEPTH + 1);
  localparam longint unsigned WATCHDOG_CLOCKS = 400000;

  localparam int unsigned READY_ALWAYS = 0;
  localparam int unsigned READY_RANDOM = 1;
  localparam int unsigned READY_STALLS = 2;
  localparam int unsigned READY_NEVER = 3;
  localparam int unsigned READY_GATE = 4;

  // Gate engine stand-in at the longest gates, with the tap offsets behind the
  // trigger and the mean event spacing in units of 1/64 sample
  localparam int unsigned FIRST_TAP = READER_RA_ENTER;
  localparam int unsigned LAST_TAP = READER_A_LEAVE;
  localparam longint TAP_OFFSET[READER_COUNT] = '{
      0, 64 * 4095, 64 * (4095 + 4095), 64 * (32767 + 4095), 64 * (32767 + 4095 + 4095), 0
  };
  localparam real EVENT_SPACING = 8000.0;

  logic clk;
  logic rst_n;

  slk_analyzer_control_if control_bus ();
  slk_analyzer_event_if event_bus ();
  slk_analyzer_read_if read_bus[READER_COUNT] ();

  slk_analyzer_history u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .control(control_bus),
      .events(event_bus),
      .gate_trigger(read_bus[READER_GATE_TRIGGER]),
      .ra_enter(read_bus[READER_RA_ENTER]),
      .ra_leave(read_bus[READER_RA_LEAVE]),
      .a_enter(read_bus[READER_A_ENTER]),
      .a_leave(read_bus[READER_A_LEAVE]),
      .rossi_trigger(read_bus[READER_ROSSI_TRIGGER])
  );

  // Reader ports as arrays
  logic               [READER_COUNT-1:0] read_valid;
  logic               [READER_COUNT-1:0] read_ready;
  slk_history_entry_t [READER_COUNT-1:0] read_entry;
  slk_history_ptr_t   [READER_COUNT-1:0] read_index;

  for (genvar reader = 0; reader < READER_COUNT; reader++) begin : gen_reader
    assign read_valid[reader] = read_bus[reader].valid;
    assign read_entry[reader] = read_bus[reader].entry;
    assign read_index[reader] = read_bus[reader].index;
    assign read_bus[reader].ready = read_ready[reader];
  end

  // Clock of 2 ns
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Test state
  int errors;
  logic [63:0] random_state;
  longint unsigned clock_count;

  // Stimulus of the current phase
  int write_every;
  int write_permille;
  int toggle_permille;
  int ready_mode[READER_COUNT];
  int ready_permille[READER_COUNT];
  int stall_left[READER_COUNT];
  logic stall_level[READER_COUNT];
  int since_write;
  int disable_left;

  // Gate engine stand-in state
  logic popped[READER_COUNT];
  logic gate_ready[READER_COUNT];
  logic stopped[READER_COUNT];
  logic stop_seen[READER_COUNT];
  longint threshold[READER_COUNT];
  logic trigger_loaded;
  longint unsigned trigger_position;
  longint event_time;
  longint gate_triggers;

  // Reference model: entries written since enable and each reader's pops
  slk_history_entry_t model_entry[2**RING_W];
  longint model_time[2**RING_W];
  longint unsigned model_writes;
  longint unsigned model_pops[READER_COUNT];
  int starve[READER_COUNT];

  // Tallies
  longint unsigned total_writes;
  longint unsigned total_pops;
  longint unsigned refused;
  longint unsigned full_clocks;
  longint unsigned disabled_writes;
  longint unsigned toggles;
  longint unsigned max_backlog;
  longint unsigned phase_max_backlog;

  // Report a mismatch
  task automatic fail(input string message);
    errors++;
    if (errors <= ERROR_LIMIT) begin
      $display("ERROR at clock %0d: %s", clock_count, message);
    end
  endtask

  // Draw from a xorshift generator, alike on every simulator
  function automatic logic [63:0] draw();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return random_state;
  endfunction

  function automatic int unsigned below(input int unsigned limit);
    logic [63:0] value;
    value = draw();
    return int'(value[62:0] % 63'(limit));
  endfunction

  // Model slot of an entry count
  function automatic logic [RING_W-1:0] slot(input longint unsigned count);
    return count[RING_W-1:0];
  endfunction

  // Oldest reader position and the entries it holds back
  function automatic longint unsigned oldest_pops();
    longint unsigned oldest;
    oldest = model_pops[0];
    for (int reader = 1; reader < READER_COUNT; reader++) begin
      if (model_pops[reader] < oldest) oldest = model_pops[reader];
    end
    return oldest;
  endfunction

  function automatic longint unsigned model_backlog();
    return model_writes - oldest_pops();
  endfunction

  function automatic logic model_full();
    return model_backlog() >= longint'(HISTORY_DEPTH);
  endfunction

  // Empty the model, as the history is emptied while disabled
  task automatic clear_model();
    model_writes = 0;
    for (int reader = 0; reader < READER_COUNT; reader++) begin
      model_pops[reader] = 0;
      starve[reader] = 0;
    end
  endtask

  // Check one clock of the ports against the model
  always @(posedge clk) begin
    clock_count++;
    if (clock_count > WATCHDOG_CLOCKS) begin
      $display("FAIL: history, cycle watchdog after %0d clocks", clock_count);
      $fatal(1, "cycle watchdog");
    end
    if (!rst_n) begin
      clear_model();
    end else if (!control_bus.enable) begin
      if (read_valid != '0) fail($sformatf("valid %b while disabled", read_valid));
      if (event_bus.full) fail("full while disabled");
      if (event_bus.valid) disabled_writes++;
      clear_model();
    end else begin
      check_clock();
    end
  end

  task automatic check_clock();
    longint unsigned backlog;
    backlog = model_backlog();
    if (event_bus.full !== (backlog >= longint'(HISTORY_DEPTH))) begin
      fail($sformatf(
           "full is %b with %0d entries free",
           event_bus.full,
           longint'(HISTORY_DEPTH) - longint'(backlog)
           ));
    end
    if (event_bus.full) full_clocks++;
    if (backlog > phase_max_backlog) phase_max_backlog = backlog;

    // Delivered entries
    for (int reader = 0; reader < READER_COUNT; reader++) begin
      longint unsigned expected;
      expected = model_pops[reader];
      popped[reader] = 1'b0;
      if (read_valid[reader] === 1'b1) begin
        starve[reader] = 0;
        if (expected >= model_writes) begin
          fail($sformatf(
               "reader %0d offers index %0d, only %0d written",
               reader,
               read_index[reader],
               model_writes
               ));
        end else if (read_index[reader] !== slk_history_ptr_t'(expected)) begin
          fail($sformatf(
               "reader %0d offers index %0d, expected %0d",
               reader,
               read_index[reader],
               slk_history_ptr_t'(expected)
               ));
        end else if (read_entry[reader] !== model_entry[slot(expected)]) begin
          fail($sformatf(
               "reader %0d index %0d entry %h, expected %h",
               reader,
               read_index[reader],
               read_entry[reader],
               model_entry[slot(
                   expected
               )]
               ));
        end
        if (read_ready[reader]) begin
          popped[reader] = 1'b1;
          model_pops[reader]++;
          total_pops++;
        end
      end else if (read_valid[reader] !== 1'b0) begin
        fail($sformatf("reader %0d valid is unknown", reader));
      end else if (expected < model_writes) begin
        starve[reader]++;
        if (starve[reader] == STARVE_LIMIT) begin
          fail($sformatf(
               "reader %0d waited %0d clocks for written entry %0d", reader, STARVE_LIMIT, expected
               ));
        end
      end
    end

    // Written entry
    if (event_bus.valid) begin
      model_entry[slot(model_writes)] = event_bus.entry;
      model_time[slot(model_writes)] = event_time;
      model_writes++;
      total_writes++;
    end
  endtask

  // Step the gate engine stand-in by the pops of the last clock and pick its
  // readers' ready. Each tap pops while its head lies at or before its threshold
  // and stops at the first head past it, and the next trigger is taken in the
  // clock after every tap has stopped, as in the gate engine.
  task automatic step_gate();
    logic all_stopped;
    all_stopped = trigger_loaded;
    for (int reader = FIRST_TAP; reader <= LAST_TAP; reader++) begin
      all_stopped = all_stopped && stopped[reader];
    end

    // Load, finish or carry on with the trigger
    if (popped[READER_GATE_TRIGGER]) begin
      trigger_loaded = 1'b1;
      trigger_position = model_pops[READER_GATE_TRIGGER] - 1;
      gate_triggers++;
      for (int reader = FIRST_TAP; reader <= LAST_TAP; reader++) begin
        threshold[reader] = model_time[slot(trigger_position)] - TAP_OFFSET[reader];
        stopped[reader] = 1'b0;
      end
    end else if (all_stopped) begin
      trigger_loaded = 1'b0;
    end else begin
      for (int reader = FIRST_TAP; reader <= LAST_TAP; reader++) begin
        stopped[reader] = stopped[reader] || stop_seen[reader];
      end
    end

    // Decide the pops of the next clock
    all_stopped = trigger_loaded;
    for (int reader = FIRST_TAP; reader <= LAST_TAP; reader++) begin
      logic at_trigger;
      logic reached;
      logic live;
      all_stopped = all_stopped && stopped[reader];
      at_trigger = model_pops[reader] == trigger_position;
      reached = read_valid[reader] === 1'b1
          && model_time[slot(model_pops[reader])] <= threshold[reader];
      live = trigger_loaded && !stopped[reader];
      gate_ready[reader] = live && !at_trigger && reached;
      stop_seen[reader] = live && (at_trigger || (read_valid[reader] === 1'b1 && !reached));
    end
    gate_ready[READER_GATE_TRIGGER] = !trigger_loaded || all_stopped;
  endtask

  // Pick the readers' ready for the next clock
  function automatic logic next_ready(input int reader);
    case (ready_mode[reader])
      READY_ALWAYS: return 1'b1;
      READY_GATE: return gate_ready[reader];
      READY_RANDOM: return below(1000) < ready_permille[reader];
      READY_STALLS: begin
        if (stall_left[reader] == 0) begin
          stall_level[reader] = !stall_level[reader];
          stall_left[reader]  = stall_level[reader] ? 1 + below(40) : 1 + below(300);
        end
        stall_left[reader]--;
        return stall_level[reader];
      end
      default: return 1'b0;
    endcase
  endfunction

  // Drive one clock: enable, a write when the model has space, ready
  task automatic drive_clock();
    logic offer;
    @(negedge clk);

    if (disable_left > 0) begin
      disable_left--;
      control_bus.enable = 1'b0;
    end else if (toggle_permille != 0 && below(1000) < toggle_permille) begin
      disable_left = below(2) == 0 ? 0 : below(8);
      control_bus.enable = 1'b0;
      toggles++;
    end else begin
      control_bus.enable = 1'b1;
    end

    since_write++;
    if (write_every != 0) begin
      offer = since_write >= write_every;
    end else begin
      offer = since_write >= MIN_WRITE_SPACING && below(1000) < write_permille;
    end
    event_bus.valid = 1'b0;
    if (offer) begin
      since_write = 0;
      if (model_full() && control_bus.enable) begin
        refused++;
      end else if (ready_mode[READER_GATE_TRIGGER] == READY_GATE) begin
        event_time += longint'(-EVENT_SPACING * $ln((real'(below(1 << 24)) + 1.0) / real'(1 << 24)));
        event_bus.valid = 1'b1;
        event_bus.entry = '{break_mark: 1'b0, counted: 1'b1, time_units: STORED_TIME_W'(event_time)};
      end else begin
        event_bus.valid = 1'b1;
        event_bus.entry = HISTORY_ENTRY_W'(draw());
      end
    end

    if (ready_mode[READER_GATE_TRIGGER] == READY_GATE) step_gate();
    for (int reader = 0; reader < READER_COUNT; reader++) begin
      read_ready[reader] = next_ready(reader);
    end
  endtask

  task automatic run(input int clocks);
    repeat (clocks) drive_clock();
  endtask

  // Set every reader alike
  task automatic all_readers(input int mode, input int permille);
    for (int reader = 0; reader < READER_COUNT; reader++) begin
      ready_mode[reader] = mode;
      ready_permille[reader] = permille;
      stall_left[reader] = 0;
      stall_level[reader] = 1'b0;
    end
  endtask

  // Disable for a few clocks so the next phase starts empty
  task automatic restart();
    disable_left = 2;
    run(3);
    phase_max_backlog = 0;
    event_time = 0;
    trigger_loaded = 1'b0;
    for (int reader = 0; reader < READER_COUNT; reader++) begin
      popped[reader] = 1'b0;
      stopped[reader] = 1'b0;
      stop_seen[reader] = 1'b0;
    end
  endtask

  task automatic phase_done(input string name);
    if (phase_max_backlog > max_backlog) max_backlog = phase_max_backlog;
    $display("phase %s: %0d writes, %0d pops, %0d refused, %0d full clocks, largest backlog %0d",
             name, total_writes, total_pops, refused, full_clocks, phase_max_backlog);
    $display("  %0d disables so far, %0d writes offered while disabled, %0d errors so far",
             toggles, disabled_writes, errors);
  endtask

  // Sustained rate with writes as fast as the input can, the readers set by the caller.
  // An event is one write and six reads, so the clocks per event are judged from the
  // writes and pops, which is exact to the few entries buffered at either end.
  task automatic measure_rate(input string name);
    longint unsigned start_full;
    longint unsigned start_clock;
    longint unsigned start_accesses;
    longint unsigned accesses;
    longint unsigned clocks;
    longint unsigned hundredths;
    write_every = MIN_WRITE_SPACING;
    toggle_permille = 0;
    restart();
    run(RATE_SETTLE - RATE_FULL_WINDOW);
    start_full = full_clocks;
    run(RATE_FULL_WINDOW);
    if (full_clocks == start_full) fail($sformatf("%s rate: history not full after settling", name));
    start_clock = clock_count;
    start_accesses = total_writes + total_pops;
    run(RATE_CLOCKS);
    accesses = total_writes + total_pops - start_accesses;
    clocks = clock_count - start_clock;
    hundredths = accesses == 0 ? 0 : (100 * ACCESSES_PER_EVENT * clocks + accesses / 2) / accesses;
    $display("  %s rate: %0d writes and pops in %0d clocks, %0d.%02d clocks per event",
             name, accesses, clocks, hundredths / 100, hundredths % 100);
    if (accesses + 64'(RATE_IN_FLIGHT) < clocks) begin
      fail($sformatf("%s rate below one event per %0d clocks", name, ACCESSES_PER_EVENT));
    end
  endtask

  initial begin
    int seed;
    longint unsigned paced_full_start;
    errors = 0;
    clock_count = 0;
    total_writes = 0;
    total_pops = 0;
    refused = 0;
    full_clocks = 0;
    disabled_writes = 0;
    toggles = 0;
    max_backlog = 0;
    phase_max_backlog = 0;
    since_write = 0;
    disable_left = 0;
    write_every = 0;
    write_permille = 0;
    toggle_permille = 0;
    clear_model();
    all_readers(READY_ALWAYS, 1000);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = 64'h9e37_79b9_7f4a_7c15 ^ 64'(seed);
    void'(draw());
    $display("history unit test, seed %0d", seed);

    // Reset from a random state
    rst_n = 1'b0;
    control_bus.enable = 1'b0;
    event_bus.valid = 1'b0;
    event_bus.entry = '0;
    read_ready = '1;
    repeat (RESET_CLOCKS) @(negedge clk);
    rst_n = 1'b1;

    // Sparse writes, every reader ready
    restart();
    write_permille = 100;
    run(3000);
    phase_done("sparse");

    // Random write rates against random ready
    for (int round = 0; round < 4; round++) begin
      restart();
      write_permille = 100 + below(900);
      for (int reader = 0; reader < READER_COUNT; reader++) begin
        ready_mode[reader] = below(3);
        ready_permille[reader] = 100 + below(900);
      end
      run(8000);
    end
    phase_done("random");

    // One reader stalled until the history fills, then released
    for (int round = 0; round < 3; round++) begin
      int stalled;
      restart();
      all_readers(READY_RANDOM, 700);
      stalled = below(READER_COUNT);
      ready_mode[stalled] = READY_NEVER;
      write_every = MIN_WRITE_SPACING;
      run(5000);
      if (!model_full()) fail($sformatf("history not full with reader %0d stalled", stalled));
      ready_mode[stalled] = READY_STALLS;
      run(3000);
      ready_mode[stalled] = READY_ALWAYS;
      write_every = 0;
      write_permille = 20;
      run(3000);
    end
    write_every = 0;
    phase_done("full");

    // Enable dropped at random under traffic, with writes offered while disabled
    restart();
    toggle_permille = 4;
    write_permille  = 400;
    for (int reader = 0; reader < READER_COUNT; reader++) begin
      ready_mode[reader] = below(3);
      ready_permille[reader] = 300 + below(700);
    end
    run(20000);
    toggle_permille = 0;
    phase_done("enable");

    // Full history cut off by a disable of one clock
    for (int round = 0; round < 3; round++) begin
      restart();
      all_readers(READY_NEVER, 0);
      write_every = MIN_WRITE_SPACING;
      run(2 * HISTORY_DEPTH + 100);
      if (!model_full()) fail("history not full with every reader stalled");
      all_readers(READY_RANDOM, 500);
      run(below(200));
      disable_left = 1;
      run(2000);
      write_every = 0;
    end
    phase_done("cut-off");

    // Writes once every seven clocks never fill the history
    restart();
    all_readers(READY_ALWAYS, 1000);
    write_every = ACCESSES_PER_EVENT;
    paced_full_start = full_clocks;
    run(20000);
    if (full_clocks != paced_full_start) fail("history full at one write per seven clocks");
    write_every = 0;
    phase_done("paced");

    // Sustained rate with every reader ready
    all_readers(READY_ALWAYS, 1000);
    measure_rate("ready");
    phase_done("rate");

    // Sustained rate with the gate engine stand-in at the longest gates
    all_readers(READY_GATE, 1000);
    ready_mode[READER_ROSSI_TRIGGER] = READY_ALWAYS;
    gate_triggers = 0;
    measure_rate("longest gates");
    $display("  longest gates: %0d triggers taken", gate_triggers);
    phase_done("gate rate");

    if (phase_max_backlog > max_backlog) max_backlog = phase_max_backlog;
    if (refused == 0) fail("no write was refused while full");
    if (toggles == 0 || disabled_writes == 0) fail("no disable under traffic");
    if (errors == 0) begin
      $display("PASS: history, %0d writes, %0d pops, %0d refused, largest backlog %0d",
               total_writes, total_pops, refused, max_backlog);
      $finish;
    end else begin
      $display("FAIL: history, %0d errors, %0d writes, %0d pops", errors, total_writes, total_pops);
      $fatal(1, "history unit test failed");
    end
  end

endmodule
