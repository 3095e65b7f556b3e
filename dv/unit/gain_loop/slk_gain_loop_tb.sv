// Gain loop unit testbench

`timescale 1ns / 1ps

module slk_gain_loop_tb;
  import slk_gain_pkg::*;

  localparam int unsigned SMALL_CHANNELS = 4;
  localparam int unsigned RESET_CLOCKS = 4;
  localparam int unsigned ERROR_LIMIT = 100;
  localparam longint unsigned WATCHDOG_CLOCKS = 1_000_000;
  localparam int unsigned RANDOM_CLOCKS = 200_000;

  // Clocks from update.valid to the last clock that can cancel it
  localparam int unsigned FLIGHT = L_UPDATE - L_TRACK - 1;
  localparam longint UPDATE_SPACING = 2;
  localparam longint CHANNEL_SPACING = 32;
  localparam int signed IMBALANCE_LIMIT = 1 << BATCH_LOG2_MAX;
  localparam logic [MAX_STEP_W-1:0] MAX_STEP_FULL = '1;

  typedef slk_gain_channel_t [GAIN_CHANNELS-1:0] channel_settings_t;

  logic clk;
  logic rst_n;

  slk_gain_config_if config_bus ();
  slk_gain_update_if update_bus ();
  slk_gain_count_if count_bus ();
  slk_gain_status_if status_bus ();
  slk_gain_config_if small_config_bus ();
  slk_gain_update_if small_update_bus ();
  slk_gain_count_if small_count_bus ();
  slk_gain_status_if small_status_bus ();

  logic [GAIN_CHANNELS*CODE_W-1:0] gain_code;
  logic [GAIN_CHANNELS-1:0] gain_strobe;
  logic [GAIN_CHANNELS*CODE_W-1:0] small_gain_code;
  logic [GAIN_CHANNELS-1:0] small_gain_strobe;

  slk_gain_loop u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .settings(config_bus),
      .update(update_bus),
      .count(count_bus),
      .status(status_bus),
      .gain_code(gain_code),
      .gain_strobe(gain_strobe)
  );

  // Same stimulus into a loop of four channels, without the updates and loads that its tracker
  // and registers would never send
  assign small_config_bus.enable = config_bus.enable;
  assign small_config_bus.tracking = config_bus.tracking;
  assign small_config_bus.global_settings = config_bus.global_settings;
  assign small_config_bus.channel_settings = config_bus.channel_settings;
  assign small_config_bus.code_write = config_bus.code_write
      && 32'(config_bus.code_channel) < SMALL_CHANNELS;
  assign small_config_bus.code_channel = config_bus.code_channel;
  assign small_config_bus.code_value = config_bus.code_value;
  assign small_update_bus.valid = update_bus.valid && 32'(update_bus.channel) < SMALL_CHANNELS;
  assign small_update_bus.channel = update_bus.channel;
  assign small_update_bus.imbalance = update_bus.imbalance;

  slk_gain_loop #(
      .NUM_CHANNELS(SMALL_CHANNELS)
  ) u_small (
      .clk(clk),
      .rst_n(rst_n),
      .settings(small_config_bus),
      .update(small_update_bus),
      .count(small_count_bus),
      .status(small_status_bus),
      .gain_code(small_gain_code),
      .gain_strobe(small_gain_strobe)
  );

  // Clock of 2 ns
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Reference loop
  class loop_model;
    string name;
    int unsigned channels;
    slk_gain_acc_t acc[GAIN_CHANNELS];
    logic at_limit[GAIN_CHANNELS];
    logic [GAIN_CHANNELS-1:0] strobe;
    logic pending[GAIN_CHANNELS];
    int unsigned age[GAIN_CHANNELS];
    int imbalance[GAIN_CHANNELS];
    logic count_update;
    logic count_limit;
    longint unsigned changes;
    longint unsigned clamps;
    longint unsigned fraction_only;
    longint unsigned unchanged;
    longint unsigned cancels;
    longint unsigned writes;

    function new(input string name, input int unsigned channels);
      this.name = name;
      this.channels = channels;
      changes = 0;
      clamps = 0;
      fraction_only = 0;
      unchanged = 0;
      cancels = 0;
      writes = 0;
      reset_state();
    endfunction

    // Return to the reset state, with every strobe due in clock 0
    function void reset_state();
      for (int channel = 0; channel < GAIN_CHANNELS; channel++) begin
        acc[channel] = {CODE_RESET, {CODE_FRAC_W{1'b0}}};
        at_limit[channel] = 1'b0;
        pending[channel] = 1'b0;
        age[channel] = 0;
        imbalance[channel] = 0;
      end
      strobe = '1;
      count_update = 1'b0;
      count_limit = 1'b0;
    endfunction

    // Apply one update to an accumulator
    static function void apply(input slk_gain_acc_t acc_in, input int imbalance,
                               input slk_gain_global_t settings, input slk_gain_channel_t limits,
                               output slk_gain_acc_t acc_out, output logic clamped);
      longint magnitude;
      longint step;
      longint delta;
      longint value;
      longint low;
      longint high;
      magnitude = imbalance < 0 ? -longint'(imbalance) : longint'(imbalance);
      step = (magnitude * longint'(settings.loop_gain)) >>> settings.loop_shift;
      if (step > longint'(settings.max_step)) step = longint'(settings.max_step);
      delta = imbalance > 0 ? -step : (imbalance < 0 ? step : 0);
      if (settings.polarity) delta = -delta;
      value = longint'(acc_in);
      low = longint'(limits.code_min) * 256;
      high = longint'(limits.code_max) * 256;
      if (value < low) low = value;
      if (value > high) high = value;
      clamped = 1'b0;
      value = value + delta;
      if (value < low) begin
        value   = low;
        clamped = 1'b1;
      end
      if (value > high) begin
        value   = high;
        clamped = 1'b1;
      end
      acc_out = slk_gain_acc_t'(value);
    endfunction

    // Advance by one clock out of reset, with the inputs of that clock
    function void step(input logic [GAIN_CHANNELS-1:0] tracking,
                       input slk_gain_global_t settings, input channel_settings_t limits,
                       input logic code_write, input int unsigned code_channel,
                       input logic [CODE_W-1:0] code_value, input logic update_valid,
                       input int unsigned update_channel, input int update_imbalance);
      logic [GAIN_CHANNELS-1:0] next_strobe;
      next_strobe   = '0;
      count_update  = 1'b0;
      count_limit   = 1'b0;

      // Take a new update
      if (update_valid && update_channel < channels) begin
        pending[update_channel]   = 1'b1;
        age[update_channel]       = 0;
        imbalance[update_channel] = update_imbalance;
      end

      // Cancel, finish or age each update in flight
      for (int channel = 0; channel < GAIN_CHANNELS; channel++) begin
        if (!pending[channel]) continue;
        if (!tracking[channel]) begin
          pending[channel] = 1'b0;
          cancels++;
        end else if (age[channel] == FLIGHT) begin
          slk_gain_acc_t next_acc;
          logic clamped;
          apply(acc[channel], imbalance[channel], settings, limits[channel], next_acc, clamped);
          if (next_acc[ACC_W-1:CODE_FRAC_W] != acc[channel][ACC_W-1:CODE_FRAC_W]) begin
            next_strobe[channel] = 1'b1;
            count_update = 1'b1;
            changes++;
          end else if (next_acc != acc[channel]) begin
            fraction_only++;
          end else begin
            unchanged++;
          end
          if (clamped) clamps++;
          count_limit = clamped;
          at_limit[channel] = clamped;
          acc[channel] = next_acc;
          pending[channel] = 1'b0;
        end else begin
          age[channel]++;
        end
      end

      // Host code load
      if (code_write && code_channel < channels) begin
        acc[code_channel] = {code_value, {CODE_FRAC_W{1'b0}}};
        at_limit[code_channel] = 1'b0;
        next_strobe[code_channel] = 1'b1;
        writes++;
      end

      strobe = next_strobe;
    endfunction

    function logic busy();
      for (int channel = 0; channel < GAIN_CHANNELS; channel++) begin
        if (pending[channel]) return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  loop_model full_model;
  loop_model small_model;

  // Test state
  int errors;
  logic [63:0] random_state;
  longint clock_now;
  longint unsigned clock_count;
  logic previous_reset;
  logic [GAIN_CHANNELS-1:0] track_level;
  longint last_update;
  longint last_channel_update[GAIN_CHANNELS];

  // Report a mismatch and stop at the limit
  function automatic void fail(input string message);
    errors++;
    $display("ERROR at clock %0d: %s", clock_now, message);
    if (errors >= ERROR_LIMIT) begin
      $display("FAIL: gain loop, stopped after %0d errors", errors);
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

  // Compare the registered outputs of one instance with its model
  function automatic void check_state(input loop_model model,
                                      input logic [GAIN_CHANNELS*CODE_W-1:0] code,
                                      input logic [GAIN_CHANNELS-1:0] strobe,
                                      input slk_gain_acc_t [GAIN_CHANNELS-1:0] accumulator,
                                      input logic [GAIN_CHANNELS-1:0] at_limit,
                                      input logic check_strobe);
    if (check_strobe && strobe !== model.strobe) begin
      fail($sformatf("%s gain_strobe %h, expected %h", model.name, strobe, model.strobe));
    end
    for (int channel = 0; channel < GAIN_CHANNELS; channel++) begin
      if (accumulator[channel] !== model.acc[channel]) begin
        fail($sformatf("%s channel %0d accumulator %h, expected %h", model.name, channel,
                       accumulator[channel], model.acc[channel]));
      end
      if (code[channel*CODE_W+:CODE_W] !== model.acc[channel][ACC_W-1:CODE_FRAC_W]) begin
        fail($sformatf("%s channel %0d gain_code %h, expected %h", model.name, channel,
                       code[channel*CODE_W+:CODE_W], model.acc[channel][ACC_W-1:CODE_FRAC_W]));
      end
      if (at_limit[channel] !== model.at_limit[channel]) begin
        fail($sformatf("%s channel %0d at_limit %b, expected %b", model.name, channel,
                       at_limit[channel], model.at_limit[channel]));
      end
    end
  endfunction

  function automatic void check_counts(input loop_model model, input logic update,
                                       input logic limit);
    if (update !== model.count_update) begin
      fail($sformatf("%s count.update %b, expected %b", model.name, update, model.count_update));
    end
    if (limit !== model.count_limit) begin
      fail($sformatf("%s count.limit %b, expected %b", model.name, limit, model.count_limit));
    end
  endfunction

  // Check every clock against the models, then advance them
  always @(posedge clk) begin
    clock_count++;
    if (clock_count > WATCHDOG_CLOCKS) begin
      $display("FAIL: gain loop, cycle watchdog after %0d clocks", clock_count);
      $fatal(1, "cycle watchdog");
    end
    if (!rst_n) begin
      if (gain_strobe !== '0) fail($sformatf("gain_strobe %h in reset", gain_strobe));
      if (small_gain_strobe !== '0) fail($sformatf("small gain_strobe %h in reset", small_gain_strobe));

      // Skip the first reset clock, which may still show the state before it
      if (previous_reset) begin
        check_state(full_model, gain_code, gain_strobe, status_bus.accumulator, status_bus.at_limit,
                    1'b0);
        check_state(small_model, small_gain_code, small_gain_strobe, small_status_bus.accumulator,
                    small_status_bus.at_limit, 1'b0);
      end
      full_model.reset_state();
      small_model.reset_state();
      previous_reset = 1'b1;
      clock_now = 0;
    end else begin
      check_state(full_model, gain_code, gain_strobe, status_bus.accumulator, status_bus.at_limit,
                  1'b1);
      check_state(small_model, small_gain_code, small_gain_strobe, small_status_bus.accumulator,
                  small_status_bus.at_limit, 1'b1);
      full_model.step(config_bus.tracking, config_bus.global_settings, config_bus.channel_settings,
                      config_bus.code_write, 32'(config_bus.code_channel), config_bus.code_value,
                      update_bus.valid, 32'(update_bus.channel), 32'(update_bus.imbalance));
      small_model.step(config_bus.tracking, config_bus.global_settings, config_bus.channel_settings,
                       config_bus.code_write, 32'(config_bus.code_channel), config_bus.code_value,
                       update_bus.valid, 32'(update_bus.channel), 32'(update_bus.imbalance));
      check_counts(full_model, count_bus.update, count_bus.limit);
      check_counts(small_model, small_count_bus.update, small_count_bus.limit);
      previous_reset = 1'b0;
      clock_now++;
    end
  end

  // Move to the next clock and drop the one-clock inputs
  task automatic next_clock();
    @(negedge clk);
    update_bus.valid = 1'b0;
    config_bus.code_write = 1'b0;
    config_bus.tracking = track_level;
  endtask

  task automatic wait_clocks(input int clocks);
    repeat (clocks) next_clock();
  endtask

  // Wait until every update in flight has landed
  task automatic drain();
    wait_clocks(L_UPDATE);
  endtask

  // Send an update in the present clock, after waiting for the spacing rules
  task automatic send_update(input int unsigned channel, input int imbalance);
    while (clock_now - last_update < UPDATE_SPACING
           || clock_now - last_channel_update[channel] < CHANNEL_SPACING) begin
      next_clock();
    end
    update_bus.valid = 1'b1;
    update_bus.channel = GAIN_CHANNEL_W'(channel);
    update_bus.imbalance = slk_gain_imbalance_t'(imbalance);
    last_update = clock_now;
    last_channel_update[channel] = clock_now;
  endtask

  // Load a code in the present clock, with the channel not tracking in it
  task automatic write_code(input int unsigned channel, input logic [CODE_W-1:0] value);
    config_bus.tracking[channel] = 1'b0;
    config_bus.code_write = 1'b1;
    config_bus.code_channel = GAIN_CHANNEL_W'(channel);
    config_bus.code_value = value;
  endtask

  // Write a code in a clock of its own and track again after it
  task automatic load_code(input int unsigned channel, input logic [CODE_W-1:0] value);
    next_clock();
    write_code(channel, value);
    next_clock();
  endtask

  // Change settings only with nothing in flight and no channel tracking
  task automatic set_globals(input logic polarity, input int unsigned loop_gain,
                             input int unsigned loop_shift, input logic [MAX_STEP_W-1:0] max_step);
    drain();
    config_bus.tracking = '0;
    config_bus.global_settings.polarity = polarity;
    config_bus.global_settings.loop_gain = LOOP_GAIN_W'(loop_gain);
    config_bus.global_settings.loop_shift = LOOP_SHIFT_W'(loop_shift);
    config_bus.global_settings.max_step = max_step;
    next_clock();
  endtask

  task automatic set_limits(input int unsigned channel, input logic [CODE_W-1:0] code_min,
                            input logic [CODE_W-1:0] code_max);
    drain();
    config_bus.tracking[channel] = 1'b0;
    config_bus.channel_settings[channel].code_min = code_min;
    config_bus.channel_settings[channel].code_max = code_max;
    next_clock();
  endtask

  function automatic int random_imbalance();
    int magnitude;
    case (below(4))
      0: magnitude = int'(below(40));
      1: magnitude = IMBALANCE_LIMIT;
      default: magnitude = int'(below(IMBALANCE_LIMIT + 1));
    endcase
    return below(2) == 0 ? magnitude : -magnitude;
  endfunction

  function automatic logic [MAX_STEP_W-1:0] random_max_step();
    case (below(6))
      0: return '0;
      1: return MAX_STEP_FULL;
      2: return MAX_STEP_W'(1 + below(4));
      3: return MAX_STEP_W'(draw());
      default: return MAX_STEP_W'(below(1 << 16));
    endcase
  endfunction

  task automatic phase_done(input string name);
    $display("phase %s: clock %0d, %0d changes, %0d fraction only, %0d unchanged, %0d clamped",
             name, clock_now, full_model.changes, full_model.fraction_only, full_model.unchanged,
             full_model.clamps);
    $display("  %0d cancelled, %0d code loads, %0d errors so far", full_model.cancels,
             full_model.writes, errors);
  endtask

  // Arithmetic at every limit of the settings
  task automatic arithmetic_limits();
    int unsigned gains[3] = '{0, 1, 255};
    int unsigned shifts[3] = '{0, 8, 15};
    logic [MAX_STEP_W-1:0] steps[3] = '{'0, MAX_STEP_W'(1), MAX_STEP_FULL};
    int imbalances[6] = '{IMBALANCE_LIMIT, -IMBALANCE_LIMIT, 1, -1, 12345, -777};
    for (int polarity = 0; polarity < 2; polarity++) begin
      foreach (gains[gain_index]) begin
        foreach (shifts[shift_index]) begin
          foreach (steps[step_index]) begin
            set_globals(polarity[0], gains[gain_index], shifts[shift_index], steps[step_index]);
            foreach (imbalances[index]) begin
              send_update(index, imbalances[index]);
              next_clock();
            end
          end
        end
      end

      // Bring every code back to the middle
      drain();
      for (int channel = 0; channel < GAIN_CHANNELS; channel++) begin
        load_code(channel, CODE_RESET);
      end
    end
    phase_done("arithmetic");
  endtask

  // Steps that round toward zero for either sign, and steps inside one code
  task automatic rounding();
    set_globals(1'b0, 1, 1, MAX_STEP_FULL);
    for (int channel = 0; channel < GAIN_CHANNELS; channel++) load_code(channel, CODE_RESET);
    foreach (full_model.acc[channel]) begin
      int imbalance;
      imbalance = channel % 2 == 0 ? -(2 * channel + 1) : 2 * channel + 1;
      send_update(channel, imbalance);
      next_clock();
    end
    drain();

    // Fraction moves up and back, then one below the code
    set_globals(1'b0, 1, 4, MAX_STEP_FULL);
    load_code(5, 16'h1234);
    send_update(5, -48);
    drain();
    send_update(5, 48);
    drain();
    send_update(5, 16);
    drain();
    set_globals(1'b1, 3, 2, MAX_STEP_FULL);
    send_update(5, 5);
    drain();
    send_update(5, -5);
    drain();
    send_update(5, -5);
    drain();
    phase_done("rounding");
  endtask

  // Codes at the ends of the accumulator and outside the limits
  task automatic limits();
    set_globals(1'b0, 255, 0, MAX_STEP_FULL);
    load_code(2, 16'h0001);
    load_code(3, 16'hFFFE);
    send_update(2, IMBALANCE_LIMIT);
    send_update(3, -IMBALANCE_LIMIT);
    drain();
    send_update(2, 3);
    send_update(3, -3);
    drain();
    send_update(2, -1);
    send_update(3, 1);
    drain();

    // Fraction at the top code, then a clamp to 0xFFFF with a zero fraction
    set_globals(1'b0, 1, 0, MAX_STEP_FULL);
    load_code(3, 16'hFFFE);
    send_update(3, -200);
    drain();
    send_update(3, -200);
    drain();
    send_update(3, -1);
    drain();

    // A code above CODE_MAX moves down by at most MAX_STEP and never up
    set_globals(1'b0, 255, 0, MAX_STEP_W'(24'h004000));
    load_code(6, CODE_RESET);
    set_limits(6, 16'h7000, 16'h7100);
    for (int round = 0; round < 100; round++) begin
      send_update(6, round % 3 == 0 ? -IMBALANCE_LIMIT : IMBALANCE_LIMIT);
      next_clock();
    end
    drain();

    // A code below CODE_MIN moves up by at most MAX_STEP and never down
    load_code(7, 16'h1000);
    set_limits(7, 16'h1800, 16'h2000);
    for (int round = 0; round < 70; round++) begin
      send_update(7, round % 3 == 0 ? IMBALANCE_LIMIT : -1000);
      next_clock();
    end
    drain();

    // The same with the other polarity, and a pinned code with CODE_MIN = CODE_MAX
    set_globals(1'b1, 200, 3, MAX_STEP_W'(24'h000300));
    load_code(8, 16'h9000);
    set_limits(8, 16'h1000, 16'h1000);
    for (int round = 0; round < 40; round++) begin
      send_update(8, round % 4 == 0 ? IMBALANCE_LIMIT : -IMBALANCE_LIMIT);
      next_clock();
    end
    drain();
    for (int channel = 6; channel <= 8; channel++) set_limits(channel, '0, '1);
    phase_done("limits");
  endtask

  // Updates of different channels two clocks apart, sixteen in a row
  task automatic back_to_back();
    set_globals(1'b0, 64, 8, MAX_STEP_W'(24'h000800));
    for (int round = 0; round < 4; round++) begin
      drain();
      for (int channel = 0; channel < GAIN_CHANNELS; channel++) begin
        send_update(round % 2 == 0 ? channel : GAIN_CHANNELS - 1 - channel, random_imbalance());
        next_clock();
      end
    end
    drain();
    phase_done("back-to-back");
  endtask

  // A tracking clear in each clock of the flight, and one just after it
  task automatic cancellation();
    set_globals(1'b0, 255, 0, MAX_STEP_FULL);
    for (int offset = L_TRACK; offset <= L_UPDATE; offset++) begin
      for (int with_write = 0; with_write < 2; with_write++) begin
        longint batch_end;
        int unsigned channel;
        channel = (offset + 3 * with_write) % GAIN_CHANNELS;
        wait_clocks(int'(CHANNEL_SPACING));
        send_update(channel, offset % 2 == 0 ? 1000 : -1000);
        batch_end = clock_now - longint'(L_TRACK);

        // Another channel lands beside it
        for (int clock = L_TRACK; clock <= L_UPDATE + 1; clock++) begin
          if (clock != L_TRACK) next_clock();
          if (clock == offset) begin
            if (with_write == 1) write_code(channel, 16'h4321 + 16'(offset));
            else config_bus.tracking[channel] = 1'b0;
          end
          if (clock == L_TRACK + 2) send_update((channel + 1) % GAIN_CHANNELS, 500);
        end
        if (clock_now - batch_end != longint'(L_UPDATE) + 1) fail("cancellation case lost its timing");
      end
    end
    drain();
    phase_done("cancellation");
  endtask

  // Reset with updates and code loads in flight
  task automatic mid_reset();
    set_globals(1'b0, 255, 0, MAX_STEP_FULL);
    for (int delay = 0; delay < L_UPDATE; delay += 3) begin
      drain();
      send_update(1, -2000);
      next_clock();
      send_update(9, 2000);
      next_clock();
      write_code(4, 16'h0F0F);
      wait_clocks(delay);
      rst_n = 1'b0;
      wait_clocks(2 + delay % 2);
      rst_n = 1'b1;
      next_clock();
      for (int channel = 0; channel < GAIN_CHANNELS; channel++) last_channel_update[channel] = -1000;
      last_update = -1000;
    end
    drain();
    phase_done("reset");
  endtask

  // Random traffic against the reference
  task automatic random_traffic(input int clocks);
    int unsigned restore_left[GAIN_CHANNELS];
    foreach (restore_left[channel]) restore_left[channel] = 0;
    set_globals(below(2) == 1, below(256), below(16), random_max_step());
    repeat (clocks) begin
      next_clock();

      // Channels whose tracking was dropped for a while
      foreach (restore_left[channel]) begin
        if (restore_left[channel] > 0) begin
          restore_left[channel]--;
          config_bus.tracking[channel] = 1'b0;
        end
      end

      case (below(1000)) inside
        [0 : 1]: begin
          set_globals(below(2) == 1, below(4) == 0 ? 255 * below(2) : below(256), below(16),
                      random_max_step());
          foreach (restore_left[channel]) restore_left[channel] = 0;
        end
        [2 : 5]: begin
          int unsigned channel;
          int unsigned low;
          int unsigned high;
          channel = below(GAIN_CHANNELS);
          low = below(1 << CODE_W);
          high = below(1 << CODE_W);
          if (low > high) begin
            int unsigned swap;
            swap = low;
            low  = high;
            high = swap;
          end
          if (below(3) == 0) begin
            low  = 0;
            high = (1 << CODE_W) - 1;
          end
          set_limits(channel, CODE_W'(low), CODE_W'(high));
        end
        [6 : 20]: begin
          int unsigned channel;
          int unsigned low;
          int unsigned high;
          channel = below(GAIN_CHANNELS);
          low = 32'(config_bus.channel_settings[channel].code_min);
          high = 32'(config_bus.channel_settings[channel].code_max);
          write_code(channel, CODE_W'(low + below(high - low + 1)));
        end
        [21 : 40]: begin
          restore_left[below(GAIN_CHANNELS)] = below(16);
        end
        [41 : 400]: begin
          int unsigned channel;
          channel = below(GAIN_CHANNELS);
          if (clock_now - last_update >= UPDATE_SPACING
              && clock_now - last_channel_update[channel] >= CHANNEL_SPACING) begin
            send_update(channel, random_imbalance());
          end
        end
        default: ;
      endcase
      if (clock_now % 50000 == 0) phase_done("random (running)");
    end
    drain();
    phase_done("random");
  endtask

  initial begin
    int seed;
    errors = 0;
    clock_now = 0;
    clock_count = 0;
    previous_reset = 1'b0;
    last_update = -1000;
    foreach (last_channel_update[channel]) last_channel_update[channel] = -1000;
    full_model = new("loop", GAIN_CHANNELS);
    small_model = new("small loop", SMALL_CHANNELS);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = 64'h9e37_79b9_7f4a_7c15 ^ 64'(seed);
    void'(draw());
    $display("gain loop unit test, seed %0d", seed);

    // Reset from a random state
    track_level = '1;
    rst_n = 1'b0;
    config_bus.enable = 1'b1;
    config_bus.tracking = track_level;
    config_bus.global_settings = '0;
    config_bus.global_settings.loop_gain = RESET_LOOP_GAIN;
    config_bus.global_settings.loop_shift = RESET_LOOP_SHIFT;
    config_bus.global_settings.max_step = RESET_MAX_STEP;
    for (int channel = 0; channel < GAIN_CHANNELS; channel++) begin
      config_bus.channel_settings[channel] = '0;
      config_bus.channel_settings[channel].code_min = RESET_CODE_MIN;
      config_bus.channel_settings[channel].code_max = RESET_CODE_MAX;
    end
    config_bus.code_write = 1'b0;
    config_bus.code_channel = '0;
    config_bus.code_value = '0;
    update_bus.valid = 1'b0;
    update_bus.channel = '0;
    update_bus.imbalance = '0;
    repeat (RESET_CLOCKS) @(negedge clk);
    rst_n = 1'b1;
    next_clock();

    // Updates at the reset settings from clock 1
    send_update(0, 300);
    next_clock();
    send_update(1, -300);
    drain();
    phase_done("reset settings");

    arithmetic_limits();
    rounding();
    limits();
    back_to_back();
    cancellation();
    mid_reset();
    random_traffic(RANDOM_CLOCKS);

    // Every kind of outcome was seen
    if (full_model.changes == 0 || full_model.fraction_only == 0 || full_model.unchanged == 0) begin
      fail("some update outcome never happened");
    end
    if (full_model.clamps == 0 || full_model.cancels == 0 || full_model.writes == 0) begin
      fail("no clamp, cancel or code load happened");
    end
    if (errors == 0) begin
      $display("PASS: gain loop, %0d clocks, %0d code changes, %0d clamps, %0d cancelled",
               clock_count, full_model.changes, full_model.clamps, full_model.cancels);
      $finish;
    end else begin
      $display("FAIL: gain loop, %0d errors", errors);
      $fatal(1, "gain loop unit test failed");
    end
  end

endmodule
