// Gain tracker unit testbench

`timescale 1ns / 1ps

module slk_gain_tracker_tb;
  import slk_gain_pkg::*;

  localparam int unsigned SMALL_CHANNELS = 4;
  localparam int unsigned RESET_CLOCKS = 4;
  localparam int unsigned ERROR_LIMIT = 100;
  localparam longint unsigned WATCHDOG_CLOCKS = 800_000;
  localparam longint TICK_CLOCKS = 1 << TICK_LOG2;
  localparam longint RECORD_SPACING = 2;
  localparam int unsigned RUN_MAX = (1 << RUN_LIMIT_W) - 1;

  // Settings changes wait this long after tracking stops, as register accesses would
  localparam int unsigned QUIET_CLOCKS = 5;
  localparam longint SETTLE_EDGE = 20;

  localparam longint COUNT_RING = 16;
  localparam longint STATUS_RING = 8;
  localparam longint HIT_RING = 4;

  // Latencies in clock numbers
  localparam longint HIT_DELAY = longint'(L_HIT);
  localparam longint TRACK_DELAY = longint'(L_TRACK);
  localparam longint COUNT_DELAY = longint'(L_COUNT);
  localparam longint UPDATE_DELAY = longint'(L_UPDATE);

  typedef struct packed {
    logic settle_skip;
    logic out_of_window;
    logic windowed;
    logic batch;
    logic lost_peak;
    logic [TIMEOUTS_INCREMENT_W-1:0] timeouts;
  } counts_t;

  typedef struct packed {
    logic valid;
    logic [GAIN_CHANNEL_W-1:0] channel;
    slk_gain_imbalance_t imbalance;
  } update_t;

  typedef struct packed {
    logic valid;
    logic [GAIN_CHANNEL_W-1:0] channel;
    slk_gain_side_e side;
  } record_t;

  typedef struct packed {
    slk_gain_track_state_t [GAIN_CHANNELS-1:0] state;
    slk_gain_counts_t [GAIN_CHANNELS-1:0] last;
    slk_gain_counts_t [GAIN_CHANNELS-1:0] counts;
    logic [GAIN_CHANNELS-1:0][CHANNEL_BATCHES_W-1:0] batches;
  } status_t;

  logic clk;
  logic rst_n;

  slk_gain_config_if config_bus ();
  slk_gain_hit_if hit_bus ();
  slk_gain_update_if update_bus ();
  slk_gain_count_if count_bus ();
  slk_gain_status_if status_bus ();
  slk_gain_hit_if small_hit_bus ();
  slk_gain_update_if small_update_bus ();
  slk_gain_count_if small_count_bus ();
  slk_gain_status_if small_status_bus ();

  slk_gain_tracker u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .settings(config_bus),
      .hit(hit_bus),
      .update(update_bus),
      .count(count_bus),
      .status(status_bus)
  );

  // Same stimulus into a tracker of four channels, without the records its input would not select
  assign small_hit_bus.valid = hit_bus.valid && 32'(hit_bus.channel) < SMALL_CHANNELS;
  assign small_hit_bus.channel = hit_bus.channel;
  assign small_hit_bus.side = hit_bus.side;

  slk_gain_tracker #(
      .NUM_CHANNELS(SMALL_CHANNELS)
  ) u_small (
      .clk(clk),
      .rst_n(rst_n),
      .settings(config_bus),
      .hit(small_hit_bus),
      .update(small_update_bus),
      .count(small_count_bus),
      .status(small_status_bus)
  );

  // Clock of 2 ns
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Reference tracker, stepped in record time
  class tracker_model;
    string name;
    int unsigned channels;
    int unsigned left[GAIN_CHANNELS];
    int unsigned right[GAIN_CHANNELS];
    int unsigned last_left[GAIN_CHANNELS];
    int unsigned last_right[GAIN_CHANNELS];
    logic [CHANNEL_BATCHES_W-1:0] batches[GAIN_CHANNELS];
    int unsigned run[GAIN_CHANNELS];
    logic run_sign[GAIN_CHANNELS];
    logic guard[GAIN_CHANNELS];
    logic timed_out[GAIN_CHANNELS];
    logic locked[GAIN_CHANNELS];
    logic [TIMEOUT_W-1:0] ticks[GAIN_CHANNELS];
    logic settle_valid[GAIN_CHANNELS];
    longint settle_start[GAIN_CHANNELS];
    longint settle_length[GAIN_CHANNELS];
    logic [GAIN_CHANNELS-1:0] tracking_before;
    logic pending[GAIN_CHANNELS];
    longint pending_end[GAIN_CHANNELS];
    int pending_imbalance[GAIN_CHANNELS];
    counts_t count_ring[COUNT_RING];
    status_t status_ring[STATUS_RING];
    update_t update_now;
    longint unsigned skips;
    longint unsigned outside;
    longint unsigned windowed;
    longint unsigned batch_ends;
    longint unsigned locks;
    longint unsigned guards;
    longint unsigned held;
    longint unsigned timeouts;
    longint unsigned updates;
    longint unsigned cancels;

    function new(input string name, input int unsigned channels);
      this.name = name;
      this.channels = channels;
      skips = 0;
      outside = 0;
      windowed = 0;
      batch_ends = 0;
      locks = 0;
      guards = 0;
      held = 0;
      timeouts = 0;
      updates = 0;
      cancels = 0;
      reset_state();
    endfunction

    function void reset_state();
      for (int channel = 0; channel < GAIN_CHANNELS; channel++) begin
        left[channel] = 0;
        right[channel] = 0;
        last_left[channel] = 0;
        last_right[channel] = 0;
        batches[channel] = '0;
        run[channel] = 0;
        run_sign[channel] = 1'b0;
        guard[channel] = 1'b0;
        timed_out[channel] = 1'b0;
        locked[channel] = 1'b0;
        ticks[channel] = '0;
        settle_valid[channel] = 1'b0;
        settle_start[channel] = 0;
        settle_length[channel] = 0;
        pending[channel] = 1'b0;
        pending_end[channel] = 0;
        pending_imbalance[channel] = 0;
      end
      tracking_before = '0;
      foreach (count_ring[index]) count_ring[index] = '0;
      foreach (status_ring[index]) status_ring[index] = '0;
      update_now = '0;
    endfunction

    function logic settling(input int unsigned channel, input longint now);
      return settle_valid[channel] && settle_start[channel] <= now
          && now < settle_start[channel] + settle_length[channel];
    endfunction

    function void start_settle(input int unsigned channel, input longint now,
                               input slk_gain_global_t settings);
      settle_valid[channel] = 1'b1;
      settle_start[channel] = now;
      settle_length[channel] = longint'(settings.settle);
    endfunction

    // Judge a finished batch
    function void end_batch(input int unsigned channel, input longint now,
                            input slk_gain_global_t settings, inout counts_t counts);
      int imbalance;
      int unsigned magnitude;
      logic sign;
      counts.batch = 1'b1;
      batch_ends++;
      last_left[channel] = left[channel];
      last_right[channel] = right[channel];
      batches[channel]++;
      imbalance = int'(right[channel]) - int'(left[channel]);
      left[channel] = 0;
      right[channel] = 0;
      ticks[channel] = '0;
      timed_out[channel] = 1'b0;
      magnitude = imbalance < 0 ? -imbalance : imbalance;
      sign = imbalance > 0;
      if (guard[channel]) begin
        held++;
      end else if (magnitude <= 32'(settings.deadband)) begin
        locked[channel] = 1'b1;
        run[channel] = 0;
        locks++;
      end else begin
        locked[channel] = 1'b0;
        if (sign != run_sign[channel]) begin
          run[channel] = 1;
          run_sign[channel] = sign;
        end else if (run[channel] < RUN_MAX) begin
          run[channel]++;
        end
        if (settings.run_limit != 0 && run[channel] == 32'(settings.run_limit)) begin
          guard[channel] = 1'b1;
          counts.lost_peak = 1'b1;
          guards++;
        end else begin
          start_settle(channel, now, settings);
          pending[channel] = 1'b1;
          pending_end[channel] = now;
          pending_imbalance[channel] = imbalance;
        end
      end
    endfunction

    // Apply every event of clock now
    function void step(input longint now, input logic [GAIN_CHANNELS-1:0] tracking,
                       input slk_gain_global_t settings, input logic code_write,
                       input int unsigned code_channel, input logic record_valid,
                       input int unsigned record_channel, input slk_gain_side_e record_side);
      counts_t counts;
      logic tick;
      counts = '0;
      tick = now % TICK_CLOCKS == TICK_CLOCKS - 1;
      update_now = '0;

      // Updates on their way, checked against the live tracking
      for (int channel = 0; channel < GAIN_CHANNELS; channel++) begin
        if (!pending[channel]) continue;
        if (!tracking[channel]) begin
          pending[channel] = 1'b0;
          cancels++;
        end else if (now == pending_end[channel] + TRACK_DELAY) begin
          update_now.valid = 1'b1;
          update_now.channel = GAIN_CHANNEL_W'(channel);
          update_now.imbalance = slk_gain_imbalance_t'(pending_imbalance[channel]);
          pending[channel] = 1'b0;
          updates++;
        end
      end

      for (int channel = 0; channel < int'(channels); channel++) begin
        logic batch_end;
        batch_end = 1'b0;

        // Start or stop of tracking
        if (tracking[channel] && !tracking_before[channel]) begin
          left[channel] = 0;
          right[channel] = 0;
          run[channel] = 0;
          ticks[channel] = '0;
          locked[channel] = 1'b0;
          timed_out[channel] = 1'b0;
          guard[channel] = 1'b0;
        end else if (!tracking[channel] && tracking_before[channel]) begin
          left[channel] = 0;
          right[channel] = 0;
          ticks[channel] = '0;
        end

        // Settle start by a code load
        if (code_write && code_channel == channel) start_settle(channel, now, settings);

        // Record of this clock
        if (record_valid && record_channel == channel && tracking[channel]) begin
          if (settle_valid[channel] && settle_start[channel] < now
              && now < settle_start[channel] + settle_length[channel]) begin
            counts.settle_skip = 1'b1;
            skips++;
          end else if (record_side == SIDE_OUT) begin
            counts.out_of_window = 1'b1;
            outside++;
          end else begin
            counts.windowed = 1'b1;
            windowed++;
            if (record_side == SIDE_LEFT) left[channel]++;
            else right[channel]++;
            if (left[channel] + right[channel] == 1 << settings.batch_log2) begin
              end_batch(channel, now, settings, counts);
              batch_end = 1'b1;
            end
          end
        end

        // Shared tick
        if (tick && !batch_end && tracking[channel]) begin
          ticks[channel]++;
          if (settings.timeout != 0 && ticks[channel] == settings.timeout) begin
            left[channel] = 0;
            right[channel] = 0;
            run[channel] = 0;
            locked[channel] = 1'b0;
            timed_out[channel] = 1'b1;
            ticks[channel] = '0;
            counts.timeouts++;
            timeouts++;
          end
        end
      end
      tracking_before = tracking;
      count_ring[int'((now + COUNT_DELAY - 1) % COUNT_RING)] = counts;
      status_ring[int'(now % STATUS_RING)] = snapshot(now);
    endfunction

    function status_t snapshot(input longint now);
      status_t status;
      status = '0;
      for (int channel = 0; channel < int'(channels); channel++) begin
        status.state[channel].ticks = ticks[channel];
        status.state[channel].run = RUN_LIMIT_W'(run[channel]);
        status.state[channel].run_sign = run_sign[channel];
        status.state[channel].guard = guard[channel];
        status.state[channel].no_peak = guard[channel] || timed_out[channel];
        status.state[channel].locked = locked[channel];
        status.state[channel].settling = settling(channel, now);
        status.state[channel].tracking = tracking_before[channel];
        status.last[channel].left = SIDE_COUNT_W'(last_left[channel]);
        status.last[channel].right = SIDE_COUNT_W'(last_right[channel]);
        status.counts[channel].left = SIDE_COUNT_W'(left[channel]);
        status.counts[channel].right = SIDE_COUNT_W'(right[channel]);
        status.batches[channel] = batches[channel];
      end
      return status;
    endfunction
  endclass

  tracker_model full_model;
  tracker_model small_model;

  // Test state
  int errors;
  logic [63:0] random_state;
  longint clock_now;
  longint unsigned clock_count;
  logic enable_level;
  logic [GAIN_CHANNELS-1:0] track_level;
  logic offer_valid;
  int unsigned offer_channel;
  slk_gain_side_e offer_side;
  longint last_offer;
  record_t hit_ring[HIT_RING];

  // Report a mismatch and stop at the limit
  function automatic void fail(input string message);
    errors++;
    $display("ERROR at clock %0d: %s", clock_now, message);
    if (errors >= ERROR_LIMIT) begin
      $display("FAIL: gain tracker, stopped after %0d errors", errors);
      $fatal(1, "too many errors");
    end
  endfunction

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

  function automatic string side_name(input slk_gain_side_e side);
    case (side)
      SIDE_LEFT: return "left";
      SIDE_RIGHT: return "right";
      default: return "out";
    endcase
  endfunction

  // Compare one instance with its model in the present clock
  function automatic void check_clock(input tracker_model model, input update_t update,
                                      input counts_t counts, input status_t status);
    counts_t expected_counts;
    status_t expected_status;
    if (update.valid !== model.update_now.valid) begin
      fail($sformatf("%s update.valid %b, expected %b", model.name, update.valid,
                     model.update_now.valid));
    end else if (update.valid && (update.channel !== model.update_now.channel
                                  || update.imbalance !== model.update_now.imbalance)) begin
      fail($sformatf("%s update of channel %0d imbalance %0d, expected channel %0d imbalance %0d",
                     model.name, update.channel, update.imbalance, model.update_now.channel,
                     model.update_now.imbalance));
    end

    expected_counts = clock_now >= COUNT_DELAY - 1 ?
        model.count_ring[int'(clock_now % COUNT_RING)] : '0;
    if (counts !== expected_counts) begin
      fail($sformatf("%s counts skip/out/windowed/batch/lost %b%b%b%b%b timeouts %0d, expected %b%b%b%b%b timeouts %0d",
                     model.name, counts.settle_skip, counts.out_of_window, counts.windowed,
                     counts.batch, counts.lost_peak, counts.timeouts,
                     expected_counts.settle_skip, expected_counts.out_of_window,
                     expected_counts.windowed, expected_counts.batch, expected_counts.lost_peak,
                     expected_counts.timeouts));
    end

    expected_status = clock_now >= COUNT_DELAY ?
        model.status_ring[int'((clock_now - COUNT_DELAY) % STATUS_RING)] : '0;
    for (int channel = 0; channel < GAIN_CHANNELS; channel++) begin
      if (status.state[channel] !== expected_status.state[channel]) begin
        fail($sformatf("%s channel %0d state %h, expected %h", model.name, channel,
                       slk_gain_state_word(status.state[channel], 1'b0),
                       slk_gain_state_word(expected_status.state[channel], 1'b0)));
      end
      if (status.last[channel] !== expected_status.last[channel]) begin
        fail($sformatf("%s channel %0d last %h, expected %h", model.name, channel,
                       status.last[channel], expected_status.last[channel]));
      end
      if (status.counts[channel] !== expected_status.counts[channel]) begin
        fail($sformatf("%s channel %0d counts %h, expected %h", model.name, channel,
                       status.counts[channel], expected_status.counts[channel]));
      end
      if (status.batches[channel] !== expected_status.batches[channel]) begin
        fail($sformatf("%s channel %0d batches %0d, expected %0d", model.name, channel,
                       status.batches[channel], expected_status.batches[channel]));
      end
    end
  endfunction

  function automatic update_t update_of(input logic valid, input logic [GAIN_CHANNEL_W-1:0] channel,
                                        input slk_gain_imbalance_t imbalance);
    update_t update;
    update.valid = valid;
    update.channel = channel;
    update.imbalance = imbalance;
    return update;
  endfunction

  function automatic counts_t counts_of(input logic settle_skip, input logic out_of_window,
                                        input logic windowed, input logic batch,
                                        input logic lost_peak,
                                        input logic [TIMEOUTS_INCREMENT_W-1:0] timeouts);
    counts_t counts;
    counts.settle_skip = settle_skip;
    counts.out_of_window = out_of_window;
    counts.windowed = windowed;
    counts.batch = batch;
    counts.lost_peak = lost_peak;
    counts.timeouts = timeouts;
    return counts;
  endfunction

  // Step the models with the inputs of this clock, then compare
  always @(posedge clk) begin
    clock_count++;
    if (clock_count > WATCHDOG_CLOCKS) begin
      $display("FAIL: gain tracker, cycle watchdog after %0d clocks", clock_count);
      $fatal(1, "cycle watchdog");
    end
    if (!rst_n) begin
      full_model.reset_state();
      small_model.reset_state();
      foreach (hit_ring[index]) hit_ring[index] = '0;
      clock_now = 0;
    end else begin
      logic record_valid;
      record_valid = offer_valid && config_bus.tracking[offer_channel];
      hit_ring[int'(clock_now % HIT_RING)] = '0;
      if (record_valid) begin
        hit_ring[int'(clock_now % HIT_RING)].valid = 1'b1;
        hit_ring[int'(clock_now % HIT_RING)].channel = GAIN_CHANNEL_W'(offer_channel);
        hit_ring[int'(clock_now % HIT_RING)].side = offer_side;
      end
      full_model.step(clock_now, config_bus.tracking, config_bus.global_settings,
                      config_bus.code_write, 32'(config_bus.code_channel), record_valid,
                      offer_channel, offer_side);
      small_model.step(clock_now, config_bus.tracking, config_bus.global_settings,
                       config_bus.code_write, 32'(config_bus.code_channel), record_valid,
                       offer_channel, offer_side);
      check_clock(full_model, update_of(update_bus.valid, update_bus.channel, update_bus.imbalance),
                  counts_of(count_bus.settle_skip, count_bus.out_of_window, count_bus.windowed,
                            count_bus.batch, count_bus.lost_peak, count_bus.timeouts),
                  {status_bus.state, status_bus.last, status_bus.counts, status_bus.batches});
      check_clock(small_model, update_of(small_update_bus.valid, small_update_bus.channel,
                                         small_update_bus.imbalance),
                  counts_of(small_count_bus.settle_skip, small_count_bus.out_of_window,
                            small_count_bus.windowed, small_count_bus.batch,
                            small_count_bus.lost_peak, small_count_bus.timeouts),
                  {small_status_bus.state, small_status_bus.last, small_status_bus.counts,
                   small_status_bus.batches});
      clock_now++;
    end
  end

  // Hits of the records three clocks back
  always @(negedge clk) begin
    record_t record;
    record = hit_ring[int'((clock_now + 1) % HIT_RING)];
    if (clock_now < HIT_DELAY) record = '0;
    hit_bus.valid = record.valid;
    hit_bus.channel = record.channel;
    hit_bus.side = record.side;
  end

  // Move to the next clock and drop the one-clock inputs
  task automatic next_clock();
    @(negedge clk);
    offer_valid = 1'b0;
    config_bus.code_write = 1'b0;
    config_bus.enable = enable_level;
    config_bus.tracking = enable_level ? track_level : '0;
  endtask

  task automatic wait_clocks(input longint clocks);
    for (longint clock = 0; clock < clocks; clock++) next_clock();
  endtask

  task automatic wait_until(input longint clock);
    if (clock_now > clock) fail($sformatf("stimulus is late for clock %0d", clock));
    while (clock_now < clock) next_clock();
  endtask

  // Apply a change of tracking in the present clock
  task automatic set_tracking(input logic enable, input logic [GAIN_CHANNELS-1:0] track);
    enable_level = enable;
    track_level = track;
    config_bus.enable = enable_level;
    config_bus.tracking = enable_level ? track_level : '0;
  endtask

  task automatic set_track(input int unsigned channel, input logic value);
    logic [GAIN_CHANNELS-1:0] track;
    track = track_level;
    track[channel] = value;
    set_tracking(enable_level, track);
  endtask

  // Offer a record in the present clock, after waiting for the record spacing
  task automatic offer(input int unsigned channel, input slk_gain_side_e side);
    while (clock_now - last_offer < RECORD_SPACING) next_clock();
    offer_valid = 1'b1;
    offer_channel = channel;
    offer_side = side;
    last_offer = clock_now;
  endtask

  task automatic offer_next(input int unsigned channel, input slk_gain_side_e side);
    next_clock();
    offer(channel, side);
  endtask

  // Offer records of one channel, the right ones first
  task automatic records(input int unsigned channel, input int unsigned rights,
                         input int unsigned lefts, input int unsigned outs);
    repeat (rights) offer_next(channel, SIDE_RIGHT);
    repeat (lefts) offer_next(channel, SIDE_LEFT);
    repeat (outs) offer_next(channel, SIDE_OUT);
  endtask

  // Load a code in the present clock of a channel that does not track
  task automatic write_code(input int unsigned channel);
    if (config_bus.tracking[channel]) fail("stimulus: code load of a tracking channel");
    config_bus.code_write = 1'b1;
    config_bus.code_channel = GAIN_CHANNEL_W'(channel);
  endtask

  // Change the global settings with the engine disabled, then track the given channels
  task automatic set_globals(input int unsigned batch_log2, input int unsigned deadband,
                             input int unsigned run_limit, input longint settle,
                             input int unsigned timeout, input logic [GAIN_CHANNELS-1:0] track);
    wait_clocks(TRACK_DELAY + 1);
    set_tracking(1'b0, track);
    wait_clocks(longint'(QUIET_CLOCKS));
    config_bus.global_settings.batch_log2 = BATCH_LOG2_W'(batch_log2);
    config_bus.global_settings.deadband = DEADBAND_W'(deadband);
    config_bus.global_settings.run_limit = RUN_LIMIT_W'(run_limit);
    config_bus.global_settings.settle = SETTLE_W'(settle);
    config_bus.global_settings.timeout = TIMEOUT_W'(timeout);
    wait_clocks(longint'(QUIET_CLOCKS));
    set_tracking(1'b1, track);
  endtask

  task automatic phase_done(input string name);
    $display("phase %s: clock %0d, %0d windowed, %0d skipped, %0d outside, %0d batches",
             name, clock_now, full_model.windowed, full_model.skips, full_model.outside,
             full_model.batch_ends);
    $display("  %0d locked, %0d guards, %0d held, %0d timeouts, %0d updates, %0d cancelled, %0d errors",
             full_model.locks, full_model.guards, full_model.held, full_model.timeouts,
             full_model.updates, full_model.cancels, errors);
  endtask

  // Records two and four clocks after an acting batch end, for SETTLE 0 to 4
  task automatic settle_spacing();
    for (longint settle = 0; settle <= 4; settle++) begin
      for (longint spacing = 2; spacing <= 4; spacing += 2) begin
        longint batch_end;
        set_globals(BATCH_LOG2_MIN, 0, 0, settle, 0, '1);
        records(3, 12, 3, 0);
        offer_next(3, SIDE_RIGHT);
        batch_end = clock_now;
        wait_until(batch_end + spacing);
        offer(3, SIDE_LEFT);
        offer_next(3, SIDE_LEFT);
        offer_next(3, SIDE_RIGHT);
        wait_clocks(COUNT_DELAY + 2);
      end
    end
    phase_done("settle spacing");
  endtask

  // Records SETTLE - 1 and SETTLE clocks after a batch end and after a code load
  task automatic settle_edges();
    for (longint late = SETTLE_EDGE - 1; late <= SETTLE_EDGE; late++) begin
      longint batch_end;
      longint write_clock;
      set_globals(BATCH_LOG2_MIN, 0, 0, SETTLE_EDGE, 0, '1);
      records(5, 16, 0, 0);
      batch_end = clock_now;

      // Other channels fill the gap
      offer_next(6, SIDE_LEFT);
      offer_next(7, SIDE_OUT);
      wait_until(batch_end + late);
      offer(5, SIDE_LEFT);
      wait_clocks(SETTLE_EDGE);

      // Code load while not tracking, then tracking from the next clock
      next_clock();
      set_track(9, 1'b0);
      wait_clocks(3);
      write_code(9);
      write_clock = clock_now;
      next_clock();
      set_track(9, 1'b1);
      wait_until(write_clock + late);
      offer(9, SIDE_RIGHT);
      wait_clocks(SETTLE_EDGE);

      // Code load with tracking starting two clocks later, and a record in the clock of the start
      next_clock();
      set_track(10, 1'b0);
      wait_clocks(3);
      write_code(10);
      write_clock = clock_now;
      wait_clocks(2);
      set_track(10, 1'b1);
      offer(10, SIDE_LEFT);
      wait_until(write_clock + late);
      offer(10, SIDE_RIGHT);
      wait_clocks(SETTLE_EDGE);
    end

    // A settle keeps the SETTLE of its start
    set_globals(BATCH_LOG2_MIN, 0, 0, 400, 0, '1);
    records(11, 16, 0, 0);
    set_globals(BATCH_LOG2_MIN, 0, 0, 3, 0, '1);
    offer_next(11, SIDE_LEFT);
    wait_clocks(400);
    offer_next(11, SIDE_LEFT);
    wait_clocks(COUNT_DELAY + 2);
    phase_done("settle edges");
  endtask

  // Deadband at and past the imbalance, the run guard and its release
  task automatic deadband_and_guard();
    // |e| = DEADBAND locks, DEADBAND + 1 acts
    set_globals(BATCH_LOG2_MIN, 2, 0, 0, 0, '1);
    records(0, 9, 7, 0);
    records(0, 7, 9, 0);
    records(0, 10, 6, 0);
    set_globals(BATCH_LOG2_MIN, 3, 0, 0, 0, '1);
    records(0, 10, 6, 0);
    records(0, 6, 10, 0);
    records(0, 8, 8, 0);

    // RUN_LIMIT 3: two batches update, the third is held, then held batches and a release
    set_globals(BATCH_LOG2_MIN, 0, 3, 0, 0, '1);
    records(1, 12, 4, 1);
    records(1, 12, 4, 0);
    records(1, 12, 4, 0);
    records(1, 4, 12, 0);
    records(1, 8, 8, 0);
    next_clock();
    set_track(1, 1'b0);
    wait_clocks(4);
    set_track(1, 1'b1);
    records(1, 12, 4, 0);

    // A sign change and a locked batch each end a run
    records(2, 12, 4, 0);
    records(2, 12, 4, 0);
    records(2, 4, 12, 0);
    records(2, 4, 12, 0);
    records(2, 8, 8, 0);
    records(2, 4, 12, 0);
    records(2, 4, 12, 0);
    records(2, 4, 12, 0);

    // RUN_SIGN stays 1 through a locked batch
    records(3, 12, 4, 0);
    records(3, 8, 8, 0);
    records(3, 12, 4, 0);
    records(3, 12, 4, 0);
    records(3, 12, 4, 0);

    // RUN_LIMIT 1 holds the first acting batch
    set_globals(BATCH_LOG2_MIN, 0, 1, 0, 0, '1);
    records(4, 12, 4, 0);
    records(4, 8, 8, 0);
    records(4, 4, 12, 0);

    // RUN_LIMIT 0 lets the run count up to 255 and stay there
    set_globals(BATCH_LOG2_MIN, 0, 0, 0, 0, '1);
    repeat (RUN_MAX + 5) records(8, 16, 0, 0);
    set_globals(BATCH_LOG2_MIN, 0, RUN_MAX, 0, 0, '1);
    repeat (RUN_MAX + 1) records(8, 0, 16, 0);
    phase_done("deadband and guard");
  endtask

  // Tracking changes in the clock of a record and around a batch end
  task automatic track_changes();
    set_globals(BATCH_LOG2_MIN, 0, 0, 0, 0, '1);

    // Stop in each clock after a batch end, up to the first that no longer cancels
    for (longint offset = 1; offset <= TRACK_DELAY + 1; offset++) begin
      longint batch_end;
      records(12, 12, 4, 0);
      batch_end = clock_now;
      wait_until(batch_end + offset);
      set_track(12, 1'b0);
      next_clock();
      set_track(12, 1'b1);
      wait_clocks(UPDATE_DELAY);
    end

    // Disable for one clock after a batch end
    records(13, 3, 13, 0);
    next_clock();
    set_tracking(1'b0, track_level);
    next_clock();
    set_tracking(1'b1, track_level);
    wait_clocks(UPDATE_DELAY);

    // Start in the clock of a record, stop in the clock after a record
    next_clock();
    set_track(14, 1'b0);
    wait_clocks(3);
    set_track(14, 1'b1);
    offer(14, SIDE_RIGHT);
    records(14, 14, 1, 0);
    next_clock();
    set_track(14, 1'b0);
    records(14, 2, 0, 0);
    set_track(14, 1'b1);
    offer_next(14, SIDE_LEFT);
    next_clock();
    set_track(14, 1'b0);
    next_clock();
    set_track(14, 1'b1);
    records(14, 16, 0, 0);
    wait_clocks(UPDATE_DELAY);

    // A half-filled batch is discarded by a stop
    records(15, 9, 0, 0);
    next_clock();
    set_track(15, 1'b0);
    next_clock();
    set_track(15, 1'b1);
    records(15, 16, 0, 0);
    wait_clocks(UPDATE_DELAY);
    phase_done("tracking changes");
  endtask

  // Sixteen channels end their batches in consecutive records
  task automatic sixteen_batches();
    set_globals(BATCH_LOG2_MIN, 0, 0, 3, 0, '1);
    for (int channel = 0; channel < GAIN_CHANNELS; channel++) begin
      records(channel, channel % 2 == 0 ? 15 : 0, channel % 2 == 0 ? 0 : 15, 0);
    end
    for (int channel = 0; channel < GAIN_CHANNELS; channel++) begin
      offer_next(channel, channel % 2 == 0 ? SIDE_RIGHT : SIDE_LEFT);
    end
    for (int channel = 0; channel < GAIN_CHANNELS; channel++) offer_next(channel, SIDE_LEFT);
    wait_clocks(UPDATE_DELAY);
    phase_done("sixteen batches");
  endtask

  // One batch of 2^15 records
  task automatic largest_batch();
    set_globals(BATCH_LOG2_MAX, 0, 0, 10, 0, '1);
    for (int index = 0; index < 1 << BATCH_LOG2_MAX; index++) begin
      offer_next(7, index % 5 == 0 ? SIDE_LEFT : SIDE_RIGHT);
      if (index % 1000 == 999) offer_next(8, SIDE_OUT);
    end
    wait_clocks(UPDATE_DELAY);
    phase_done("batch of 2^15");
  endtask

  function automatic longint next_tick(input longint after);
    return (after / TICK_CLOCKS + 1) * TICK_CLOCKS - 1;
  endfunction

  // Timeouts: a batch end in the tick clock, a record in the tick clock, repeats and TIMEOUT 0
  task automatic timeouts();
    longint tick;

    // TIMEOUT 0 lets TICKS count with no timeout
    tick = next_tick(clock_now + 200);
    set_globals(BATCH_LOG2_MIN, 0, 0, 0, 0, '1);
    wait_until(tick + 10);
    phase_done("ticks without timeout");

    // TIMEOUT 1: a batch end in the tick clock wins, a start in it counts the tick
    tick = next_tick(clock_now + 200);
    set_globals(BATCH_LOG2_MIN, 0, 0, 0, 1, 16'hFFF7);
    records(0, 10, 3, 0);
    records(1, 4, 0, 2);
    wait_until(tick - 34);
    records(5, 15, 0, 0);
    wait_until(tick - 4);
    set_track(2, 1'b0);
    wait_until(tick);
    set_track(3, 1'b1);
    set_track(4, 1'b0);
    offer(5, SIDE_RIGHT);
    if (clock_now != tick) fail("tick case lost its timing");
    wait_clocks(COUNT_DELAY + 2);
    phase_done("timeout with a batch end");

    // A record in the tick clock is counted and then discarded, repeated timeouts
    tick = next_tick(clock_now);
    records(6, 5, 4, 0);
    wait_until(tick);
    offer(6, SIDE_LEFT);
    wait_clocks(COUNT_DELAY + 2);
    records(6, 16, 0, 0);
    records(6, 1, 0, 0);
    tick = next_tick(clock_now);
    wait_until(tick - 40);
    records(7, 16, 0, 0);
    wait_until(tick);
    offer(6, SIDE_OUT);
    wait_clocks(COUNT_DELAY + 2);
    phase_done("timeout with a record");

    // TIMEOUT 2 needs two ticks, and a batch end between them restarts the count
    tick = next_tick(clock_now + 200);
    set_globals(BATCH_LOG2_MIN, 0, 0, 0, 2, '1);
    wait_until(tick + 100);
    records(9, 16, 0, 0);
    tick = next_tick(clock_now);
    wait_until(tick + 10);
    phase_done("timeout of two ticks");
  endtask

  // Random traffic against the reference
  task automatic random_traffic(input longint end_clock, input int unsigned permille);
    int unsigned restore_left[GAIN_CHANNELS];
    int unsigned silent;
    foreach (restore_left[channel]) restore_left[channel] = 0;
    silent = below(GAIN_CHANNELS);
    while (clock_now < end_clock - 40) begin
      next_clock();
      foreach (restore_left[channel]) begin
        if (restore_left[channel] > 0) begin
          restore_left[channel]--;
          if (restore_left[channel] == 0) set_track(channel, 1'b1);
        end
      end
      case (below(10000)) inside
        [0 : 2]: begin
          longint settle;
          case (below(4))
            0: settle = longint'(below(4));
            1: settle = longint'(below(100));
            2: settle = longint'(below(2000));
            default: settle = longint'(below(40000));
          endcase
          set_globals(BATCH_LOG2_MIN + (below(4) == 0 ? below(12) : below(3)), below(4) * below(6),
                      below(3) == 0 ? 0 : 1 + below(8), settle, below(4) == 0 ? 0 : 1 + below(2),
                      '1);
          foreach (restore_left[channel]) restore_left[channel] = 0;
          silent = below(GAIN_CHANNELS);
        end
        [3 : 30]: begin
          int unsigned channel;
          channel = below(GAIN_CHANNELS);
          if (restore_left[channel] == 0) begin
            set_track(channel, 1'b0);
            restore_left[channel] = 1 + below(20);
          end
        end
        [31 : 50]: begin
          int unsigned channel;
          channel = below(GAIN_CHANNELS);
          if (!config_bus.tracking[channel]) write_code(channel);
        end
        default: begin
          if (below(1000) < permille) begin
            int unsigned channel;
            channel = below(GAIN_CHANNELS);
            if (channel != silent && clock_now - last_offer >= RECORD_SPACING) begin
              int unsigned pick;
              pick = below(100);
              offer(channel, pick < 10 ? SIDE_OUT : (pick < 10 + 40 + channel ? SIDE_RIGHT : SIDE_LEFT));
            end
          end
        end
      endcase
      if (clock_now % 20000 == 0) phase_done("random (running)");
    end
    next_clock();
    set_tracking(1'b1, '1);
    wait_until(end_clock);
    phase_done("random");
  endtask

  initial begin
    int seed;
    errors = 0;
    clock_now = 0;
    clock_count = 0;
    last_offer = -100;
    offer_valid = 1'b0;
    offer_channel = 0;
    offer_side = SIDE_OUT;
    foreach (hit_ring[index]) hit_ring[index] = '0;
    full_model = new("tracker", GAIN_CHANNELS);
    small_model = new("small tracker", SMALL_CHANNELS);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = 64'h9e37_79b9_7f4a_7c15 ^ 64'(seed);
    void'(draw());
    $display("gain tracker unit test, seed %0d", seed);

    // Reset from a random state
    rst_n = 1'b0;
    enable_level = 1'b0;
    track_level = '0;
    config_bus.enable = 1'b0;
    config_bus.tracking = '0;
    config_bus.global_settings = '0;
    config_bus.global_settings.class_mask = GAIN_RESET_CLASS_MASK;
    config_bus.global_settings.flag_reject_mask = GAIN_RESET_FLAG_REJECT_MASK;
    config_bus.global_settings.batch_log2 = RESET_BATCH_LOG2;
    config_bus.global_settings.deadband = RESET_DEADBAND;
    config_bus.global_settings.loop_gain = RESET_LOOP_GAIN;
    config_bus.global_settings.loop_shift = RESET_LOOP_SHIFT;
    config_bus.global_settings.max_step = RESET_MAX_STEP;
    config_bus.global_settings.settle = RESET_SETTLE;
    config_bus.global_settings.run_limit = RESET_RUN_LIMIT;
    config_bus.global_settings.timeout = RESET_TIMEOUT;
    config_bus.channel_settings = '0;
    config_bus.code_write = 1'b0;
    config_bus.code_channel = '0;
    config_bus.code_value = '0;
    repeat (RESET_CLOCKS) @(negedge clk);
    rst_n = 1'b1;

    // Tracking from clock 0 with a record in it
    set_tracking(1'b1, '1);
    offer(0, SIDE_LEFT);
    records(1, 3, 2, 1);
    wait_clocks(COUNT_DELAY + 2);
    phase_done("clock 0");

    settle_spacing();
    settle_edges();
    deadband_and_guard();
    track_changes();
    sixteen_batches();
    largest_batch();
    timeouts();
    random_traffic(next_tick(clock_now) + 30000, 300);
    random_traffic(next_tick(clock_now) + 20000, 600);

    if (full_model.skips == 0 || full_model.guards == 0 || full_model.held == 0
        || full_model.timeouts == 0 || full_model.cancels == 0 || full_model.locks == 0) begin
      fail("some tracker outcome never happened");
    end
    if (errors == 0) begin
      $display("PASS: gain tracker, %0d clocks, %0d batches, %0d updates, %0d timeouts", clock_count,
               full_model.batch_ends, full_model.updates, full_model.timeouts);
      $finish;
    end else begin
      $display("FAIL: gain tracker, %0d errors", errors);
      $fatal(1, "gain tracker unit test failed");
    end
  end

endmodule
