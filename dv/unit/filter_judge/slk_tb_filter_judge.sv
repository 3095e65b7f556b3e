// Filter judge unit testbench

`timescale 1ns / 1ps

module slk_tb_filter_judge;
  import slk_filter_pkg::*;

  localparam int unsigned RESET_CLOCKS = 4;
  localparam int unsigned ERROR_LIMIT = 100;
  localparam longint unsigned WATCHDOG_CLOCKS = 1_000_000;
  localparam int unsigned RANDOM_RECORDS = 40_000;
  localparam int unsigned EPOCH_RECORDS = 500;

  // Record fields where the specification places them
  localparam int unsigned TIMESTAMP_LSB = 0;
  localparam int unsigned TIMESTAMP_BITS = 48;
  localparam int unsigned FRACTION_LSB = 48;
  localparam int unsigned FRACTION_BITS = 6;
  localparam int unsigned CHANNEL_LSB = 56;
  localparam int unsigned CHANNEL_BITS = 4;
  localparam int unsigned CLASS_LSB = 85;
  localparam int unsigned CLASS_BITS = 2;
  localparam int unsigned FLAGS_LSB = 88;
  localparam int unsigned FLAGS_BITS = 16;
  localparam int unsigned EXTENSION_LSB = 112;
  localparam int unsigned EXTENSION_BITS = 16;

  localparam int unsigned SLOTS = FILTER_CHANNELS + 1;
  localparam int unsigned VETO_SLOT = FILTER_CHANNELS;
  localparam int unsigned LOW_BITS = 35;

  localparam logic [1:0] GAMMA = 2'd0;
  localparam logic [1:0] NEUTRON = 2'd1;
  localparam logic [1:0] AMBIGUOUS = 2'd2;
  localparam int unsigned CHANNEL_FAULT_BIT = 9;
  localparam logic [15:0] NO_FLAGS = 16'h0000;
  localparam logic [15:0] PILEUP = 16'h0001;
  localparam logic [31:0] WINDOW_MAX = '1;

  typedef logic [KEY_W-1:0] key_t;
  typedef logic [DEADLINE_W-1:0] deadline_t;
  typedef logic [FILTER_RECORD_W-1:0] record_t;
  typedef logic [FILTER_CHANNELS-1:0] mask_t;

  // Expected verdict and strobes of one record
  typedef struct packed {
    logic [63:0] arrival;
    logic        enabled;
    record_t     record;
    logic        drop;
    logic        tag_crosstalk;
    logic        tag_vetoed;
    logic        crosstalk;
    logic        vetoed;
    logic        order_error;
    logic [3:0]  channel;
  } verdict_t;

  logic clk;
  logic rst_n;

  slk_filter_config_if config_bus ();
  slk_filter_record_if record_bus ();
  slk_filter_verdict_if verdict_bus ();
  slk_filter_count_if count_bus ();
  slk_filter_status_if status_bus ();

  slk_filter_judge u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .settings(config_bus),
      .records(record_bus),
      .verdicts(verdict_bus),
      .count(count_bus),
      .status(status_bus)
  );

  // Clock of 2 ns
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Test state
  int                     errors;
  logic            [63:0] random_state;
  longint                 clock_now;
  longint unsigned        clock_count;
  logic                   previous_reset;
  verdict_t               expected_q      [$];

  // Input unit as the judge sees it
  logic                   enable_level;
  logic                   fresh_level;
  logic                   arrival_pending;
  record_t                arrival_record;
  logic                   arrival_enable;
  logic                   arrival_fresh;
  longint                 last_arrival;

  assign config_bus.enable = enable_level;

  // Reference state
  deadline_t       model_deadline      [SLOTS];
  logic            model_open          [SLOTS];
  key_t            model_previous;

  // Outcomes seen by the reference
  longint unsigned records_sent;
  longint unsigned disabled_records;
  longint unsigned crosstalk_records;
  longint unsigned vetoed_records;
  longint unsigned both_records;
  longint unsigned dropped_records;
  longint unsigned tagged_records;
  longint unsigned order_errors;
  longint unsigned source_order_errors;
  longint unsigned fresh_closes;
  longint unsigned window_end_hits;
  longint unsigned window_end_misses;
  longint unsigned veto_end_hits;
  longint unsigned veto_end_misses;
  longint unsigned veto_records;
  longint unsigned chained_hits;

  // Report a mismatch and stop at the limit
  function automatic void fail(input string message);
    errors++;
    $display("ERROR at clock %0d: %s", clock_now, message);
    if (errors >= ERROR_LIMIT) begin
      $display("FAIL: filter judge, stopped after %0d errors", errors);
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

  // Build a record with random bits outside the fields the judge reads
  function automatic record_t make_record(input key_t key, input int unsigned channel,
                                          input logic [1:0] class_code, input logic [15:0] flags);
    record_t record;
    record = {draw(), draw(), draw(), draw()};
    record[EXTENSION_LSB+:EXTENSION_BITS] = key[KEY_W-1-:EXTENSION_BITS];
    record[TIMESTAMP_LSB+:TIMESTAMP_BITS] = key[FRACTION_BITS+:TIMESTAMP_BITS];
    record[FRACTION_LSB+:FRACTION_BITS] = key[FRACTION_BITS-1:0];
    record[CHANNEL_LSB+:CHANNEL_BITS] = CHANNEL_BITS'(channel);
    record[CLASS_LSB+:CLASS_BITS] = class_code;
    record[FLAGS_LSB+:FLAGS_BITS] = flags;
    return record;
  endfunction

  function automatic key_t key_of(input longint unsigned high, input longint unsigned low);
    return {35'(high), 35'(low)};
  endfunction

  // Close every window and forget the previous record
  function automatic void model_reset();
    foreach (model_open[slot]) model_open[slot] = 1'b0;
  endfunction

  // Judge one record by the rules, against the state that every earlier record left
  function automatic verdict_t model_judge(input longint arrival, input record_t record,
                                           input logic enabled, input logic fresh);
    verdict_t                    verdict;
    key_t                        key;
    deadline_t                   wide_key;
    int unsigned                 channel;
    logic                 [ 1:0] class_code;
    logic                 [15:0] flags;
    logic                        veto_channel;
    logic                        any_open;
    logic                        crosstalk_hit;
    logic                        veto_hit;
    logic                        crosstalk_holds;
    logic                        veto_holds;
    slk_filter_settings_t        now;

    now = config_bus.rules;
    key = {
      record[EXTENSION_LSB+:EXTENSION_BITS],
      record[TIMESTAMP_LSB+:TIMESTAMP_BITS],
      record[FRACTION_LSB+:FRACTION_BITS]
    };
    wide_key = deadline_t'(key);
    channel = int'(record[CHANNEL_LSB+:CHANNEL_BITS]);
    class_code = record[CLASS_LSB+:CLASS_BITS];
    flags = record[FLAGS_LSB+:FLAGS_BITS];

    verdict = '0;
    verdict.arrival = arrival;
    verdict.enabled = enabled;
    verdict.record = record;
    verdict.channel = 4'(channel);
    records_sent++;
    if (!enabled) begin
      disabled_records++;
      return verdict;
    end

    // Close every window for a first record or an order error
    verdict.order_error = !fresh && key < model_previous;
    any_open = 1'b0;
    foreach (model_open[slot]) any_open |= model_open[slot];
    if (fresh && any_open) fresh_closes++;
    if (fresh || verdict.order_error) begin
      foreach (model_open[slot]) model_open[slot] = 1'b0;
    end

    // Cross-talk against the open deadlines of the neighbors
    veto_channel  = now.veto_channels[channel];
    crosstalk_hit = 1'b0;
    if (!veto_channel && now.xt_target_class[class_code]) begin
      for (int source = 0; source < FILTER_CHANNELS; source++) begin
        if (config_bus.neighbors[channel][source] && model_open[source]) begin
          if (wide_key <= model_deadline[source]) crosstalk_hit = 1'b1;
          if (wide_key == model_deadline[source]) window_end_hits++;
          if (wide_key == model_deadline[source] + 1'b1) window_end_misses++;
        end
      end
    end

    // Veto against the veto deadline
    veto_hit = 1'b0;
    if (!veto_channel && model_open[VETO_SLOT]) begin
      veto_hit = wide_key <= model_deadline[VETO_SLOT];
      if (wide_key == model_deadline[VETO_SLOT]) veto_end_hits++;
      if (wide_key == model_deadline[VETO_SLOT] + 1'b1) veto_end_misses++;
    end

    // Actions
    crosstalk_holds = crosstalk_hit && now.xt_action != ACTION_OFF;
    veto_holds = veto_hit && now.veto_action != ACTION_OFF;
    verdict.crosstalk = crosstalk_holds;
    verdict.vetoed = veto_holds;
    verdict.drop = crosstalk_holds && now.xt_action == ACTION_DROP
        || veto_holds && now.veto_action == ACTION_DROP;
    verdict.tag_crosstalk = crosstalk_holds && !verdict.drop;
    verdict.tag_vetoed = veto_holds && !verdict.drop;

    // The record's own update, whatever its verdict
    if (!veto_channel && now.xt_source_class[class_code]
        && (flags & now.source_flag_reject) == '0) begin
      if (crosstalk_hit) chained_hits++;
      if (verdict.order_error) source_order_errors++;
      model_deadline[channel] = wide_key + deadline_t'(now.xt_window);
      model_open[channel] = 1'b1;
    end
    if (veto_channel) veto_records++;
    if (veto_channel && (flags & now.veto_flag_reject) == '0) begin
      model_deadline[VETO_SLOT] = wide_key + deadline_t'(now.veto_window);
      model_open[VETO_SLOT] = 1'b1;
    end
    model_previous = key;

    if (crosstalk_holds) crosstalk_records++;
    if (veto_holds) vetoed_records++;
    if (crosstalk_holds && veto_holds) both_records++;
    if (verdict.drop) dropped_records++;
    if (verdict.tag_crosstalk || verdict.tag_vetoed) tagged_records++;
    if (verdict.order_error) order_errors++;
    return verdict;
  endfunction

  // Compare the judge's outputs with the reference in one clock
  task automatic check_clock();
    logic     busy_expected;
    logic     empty_expected;
    verdict_t verdict;
    busy_expected  = 1'b0;
    empty_expected = 1'b1;
    foreach (expected_q[index]) begin
      if (longint'(expected_q[index].arrival) < clock_now) begin
        empty_expected = 1'b0;
        if (expected_q[index].enabled) busy_expected = 1'b1;
      end
    end
    if (status_bus.busy !== busy_expected) begin
      fail($sformatf("busy %b, expected %b", status_bus.busy, busy_expected));
    end
    if (status_bus.judge_empty !== empty_expected) begin
      fail($sformatf("judge_empty %b, expected %b", status_bus.judge_empty, empty_expected));
    end

    if (expected_q.size() > 0 && longint'(expected_q[0].arrival) + longint'(L_JUDGE) == clock_now) begin
      verdict = expected_q.pop_front();
      if (verdict_bus.valid !== 1'b1) begin
        fail($sformatf("no verdict for the record of clock %0d", verdict.arrival));
      end else begin
        if (verdict_bus.record !== verdict.record) begin
          fail($sformatf("verdict of clock %0d carries another record", verdict.arrival));
        end
        if ({verdict_bus.drop, verdict_bus.tag_crosstalk, verdict_bus.tag_vetoed}
            !== {verdict.drop, verdict.tag_crosstalk, verdict.tag_vetoed}) begin
          fail($sformatf(
               "record of clock %0d, channel %0d: drop %b tags %b%b, expected %b %b%b",
               verdict.arrival,
               verdict.channel,
               verdict_bus.drop,
               verdict_bus.tag_crosstalk,
               verdict_bus.tag_vetoed,
               verdict.drop,
               verdict.tag_crosstalk,
               verdict.tag_vetoed
               ));
        end
      end
      if ({count_bus.dropped, count_bus.crosstalk, count_bus.vetoed, count_bus.order_error}
          !== {verdict.drop, verdict.crosstalk, verdict.vetoed, verdict.order_error}) begin
        fail($sformatf(
             "record of clock %0d: strobes %b%b%b%b, expected %b%b%b%b (drop, xt, veto, order)",
             verdict.arrival,
             count_bus.dropped,
             count_bus.crosstalk,
             count_bus.vetoed,
             count_bus.order_error,
             verdict.drop,
             verdict.crosstalk,
             verdict.vetoed,
             verdict.order_error
             ));
      end
      if ((verdict.drop || verdict.crosstalk || verdict.vetoed || verdict.order_error)
          && count_bus.channel !== verdict.channel) begin
        fail($sformatf("strobe channel %0d, expected %0d", count_bus.channel, verdict.channel));
      end
    end else begin
      if (verdict_bus.valid !== 1'b0) fail("verdict without a record due");
      if ({count_bus.dropped, count_bus.crosstalk, count_bus.vetoed, count_bus.order_error}
          !== 4'b0000) begin
        fail("count strobe without a record due");
      end
    end
  endtask

  // Check every clock, then count it
  always @(posedge clk) begin
    clock_count++;
    if (clock_count > WATCHDOG_CLOCKS) begin
      $display("FAIL: filter judge, cycle watchdog after %0d clocks", clock_count);
      $fatal(1, "cycle watchdog");
    end
    if (!rst_n) begin
      // Skip the first reset clock, which may still show the state before it
      if (previous_reset && (verdict_bus.valid !== 1'b0 || status_bus.judge_empty !== 1'b1)) begin
        fail("verdict or occupancy in reset");
      end
      expected_q.delete();
      model_reset();
      previous_reset = 1'b1;
    end else begin
      check_clock();
      previous_reset = 1'b0;
    end
    clock_now++;
  end

  // Move to the next clock as the input unit would
  // Between records the port carries random values, which the judge must ignore.
  task automatic next_clock();
    if (!rst_n || !enable_level) begin
      fresh_level = 1'b1;
    end else if (arrival_pending && arrival_enable) begin
      fresh_level = 1'b0;
    end
    @(negedge clk);
    record_bus.valid  = arrival_pending && rst_n;
    record_bus.record = arrival_pending ? arrival_record : {draw(), draw(), draw(), draw()};
    record_bus.fields = slk_filter_fields(record_bus.record);
    record_bus.enable = arrival_pending ? arrival_enable : draw() % 2 == 0;
    record_bus.fresh  = arrival_pending ? arrival_fresh : draw() % 2 == 0;
    arrival_pending   = 1'b0;
  endtask

  task automatic wait_clocks(input int clocks);
    repeat (clocks) next_clock();
  endtask

  // Let every record in the judge leave
  task automatic drain();
    wait_clocks(L_JUDGE + 1);
  endtask

  // A record's second beat in the present clock
  task automatic arrive(input record_t record);
    if (clock_now - last_arrival < 2) fail("testbench: records closer than two clocks");
    if (!rst_n) fail("testbench: record in reset");
    arrival_pending = 1'b1;
    arrival_record  = record;
    arrival_enable  = enable_level;
    arrival_fresh   = enable_level && fresh_level;
    expected_q.push_back(model_judge(clock_now, record, arrival_enable, arrival_fresh));
    last_arrival = clock_now;
  endtask

  task automatic send(input key_t key, input int unsigned channel, input logic [1:0] class_code,
                      input logic [15:0] flags, input int gap = 2);
    arrive(make_record(key, channel, class_code, flags));
    wait_clocks(gap);
  endtask

  // ENABLE low for one clock, so the next record finds every window closed
  task automatic restart();
    enable_level = 1'b0;
    next_clock();
    enable_level = 1'b1;
    next_clock();
  endtask

  // Stop for a settings change, as the write rules ask: no enabled record in the judge
  // and ENABLE low. The caller changes the settings in the present clock.
  task automatic stop();
    enable_level = 1'b0;
    drain();
  endtask

  task automatic start();
    next_clock();
    enable_level = 1'b1;
    next_clock();
  endtask

  task automatic default_settings();
    config_bus.rules.xt_action = ACTION_TAG;
    config_bus.rules.veto_action = ACTION_TAG;
    config_bus.rules.xt_window = 32'd960;
    config_bus.rules.veto_window = 32'd38400;
    config_bus.rules.xt_source_class = 4'h2;
    config_bus.rules.xt_target_class = 4'h2;
    config_bus.rules.source_flag_reject = 16'h02E9;
    config_bus.rules.veto_flag_reject = 16'h0200;
    config_bus.rules.veto_channels = '0;
    foreach (config_bus.neighbors[channel]) config_bus.neighbors[channel] = '0;
  endtask

  task automatic phase_done(input string name);
    $display("phase %s: clock %0d, %0d records, %0d disabled, %0d cross-talk, %0d vetoed, %0d both",
             name, clock_now, records_sent, disabled_records, crosstalk_records, vetoed_records,
             both_records);
    $display("  %0d dropped, %0d tagged, %0d order errors (%0d on sources), %0d fresh closes",
             dropped_records, tagged_records, order_errors, source_order_errors, fresh_closes);
    $display("  window ends %0d hit %0d missed, veto ends %0d hit %0d missed, %0d errors so far",
             window_end_hits, window_end_misses, veto_end_hits, veto_end_misses, errors);
  endtask

  // Targets at the end of the window and one above it
  task automatic window_ends();
    key_t bases[4];
    stop();
    default_settings();
    config_bus.neighbors[5] = mask_t'(1) << 4;
    config_bus.rules.veto_channels = mask_t'(1) << 15;
    start();
    bases[0] = key_of(3, 1000);
    bases[1] = key_of(77, (64'd1 << LOW_BITS) - 100);
    bases[2] = key_of(5, (64'd1 << LOW_BITS) - 1);
    bases[3] = key_of((64'd1 << LOW_BITS) - 2, (64'd1 << LOW_BITS) - 20);
    foreach (bases[index]) begin
      key_t window;
      window = index == 2 ? key_t'(1) : key_t'(960);
      stop();
      config_bus.rules.xt_window   = 32'(window);
      config_bus.rules.veto_window = 32'(window);
      start();

      // Cross-talk rule
      send(bases[index], 4, NEUTRON, NO_FLAGS);
      send(bases[index] + window, 5, NEUTRON, NO_FLAGS);
      send(bases[index] + window + 1, 5, NEUTRON, NO_FLAGS);
      restart();

      // Target below the deadline in the high half and above it in the low half
      send(bases[index], 4, NEUTRON, NO_FLAGS);
      send(bases[index] + window / 16, 5, NEUTRON, NO_FLAGS);
      restart();

      // Veto rule
      send(bases[index], 15, GAMMA, PILEUP);
      send(bases[index] + window, 3, GAMMA, NO_FLAGS);
      send(bases[index] + window + 1, 3, NEUTRON, NO_FLAGS);
      restart();
    end

    // Deadlines above the largest key
    stop();
    config_bus.rules.xt_window   = WINDOW_MAX;
    config_bus.rules.veto_window = WINDOW_MAX;
    start();
    send(key_t'('1) - 5, 4, NEUTRON, NO_FLAGS);
    send(key_t'('1) - 5, 15, NEUTRON, NO_FLAGS);
    send(key_t'('1), 5, NEUTRON, NO_FLAGS);
    restart();
    send(key_t'('1) - key_t'(WINDOW_MAX) - 1, 4, NEUTRON, NO_FLAGS);
    send(key_t'('1) - 1, 5, NEUTRON, NO_FLAGS);
    send(key_t'('1), 5, NEUTRON, NO_FLAGS);
    drain();
    phase_done("window ends");
  endtask

  // A window of zero takes only the source's own key
  task automatic zero_window();
    stop();
    default_settings();
    config_bus.neighbors[5] = mask_t'(1) << 4;
    config_bus.rules.veto_channels = mask_t'(1) << 15;
    config_bus.rules.xt_window = '0;
    config_bus.rules.veto_window = '0;
    start();
    send(key_of(9, 500), 4, NEUTRON, NO_FLAGS);
    send(key_of(9, 500), 5, NEUTRON, NO_FLAGS);
    send(key_of(9, 501), 5, NEUTRON, NO_FLAGS);
    send(key_of(9, 600), 15, NEUTRON, NO_FLAGS);
    send(key_of(9, 600), 6, NEUTRON, NO_FLAGS);
    send(key_of(9, 601), 6, NEUTRON, NO_FLAGS);
    drain();
    phase_done("zero window");
  endtask

  // Equal keys in both channel orders, and a channel in its own mask
  task automatic equal_keys();
    stop();
    default_settings();
    config_bus.neighbors[2] = mask_t'(1) << 3;
    config_bus.neighbors[3] = mask_t'(1) << 2;
    config_bus.neighbors[6] = mask_t'(1) << 6;
    start();
    send(key_of(1, 40), 2, NEUTRON, NO_FLAGS);
    send(key_of(1, 40), 3, NEUTRON, NO_FLAGS);
    restart();
    send(key_of(1, 80), 3, NEUTRON, NO_FLAGS);
    send(key_of(1, 80), 2, NEUTRON, NO_FLAGS);
    restart();

    // Own deadline only from earlier records of the channel
    send(key_of(1, 100), 6, NEUTRON, NO_FLAGS);
    send(key_of(1, 100), 6, NEUTRON, NO_FLAGS);
    send(key_of(1, 1060), 6, NEUTRON, NO_FLAGS);
    send(key_of(1, 2021), 6, NEUTRON, NO_FLAGS, 3);
    send(key_of(1, 2021), 6, NEUTRON, PILEUP, 4);
    send(key_of(1, 2982), 6, NEUTRON, NO_FLAGS);
    drain();
    phase_done("equal keys");
  endtask

  // A neutron scattering through three detectors, with each action
  task automatic chains();
    for (int action = 0; action < 3; action++) begin
      stop();
      default_settings();
      config_bus.rules.xt_action = slk_filter_action_e'(action);
      config_bus.rules.xt_window = 32'd100;
      config_bus.neighbors[1] = mask_t'(1) << 0;
      config_bus.neighbors[2] = mask_t'(1) << 1;
      start();
      send(key_of(2, 10), 0, NEUTRON, NO_FLAGS);
      send(key_of(2, 90), 1, NEUTRON, NO_FLAGS);
      send(key_of(2, 170), 2, NEUTRON, NO_FLAGS);
      send(key_of(2, 271), 2, NEUTRON, NO_FLAGS);

      // The chain ends where the middle record carries a rejected flag
      restart();
      send(key_of(2, 1000), 0, NEUTRON, NO_FLAGS);
      send(key_of(2, 1050), 1, NEUTRON, PILEUP);
      send(key_of(2, 1120), 2, NEUTRON, NO_FLAGS);
      drain();
    end

    // Every channel the neighbor of the one before, records two clocks apart
    stop();
    default_settings();
    config_bus.rules.xt_action = ACTION_DROP;
    config_bus.rules.xt_window = 32'd20;
    for (int channel = 1; channel < FILTER_CHANNELS; channel++) begin
      config_bus.neighbors[channel] = mask_t'(1) << (channel - 1);
    end
    config_bus.neighbors[0] = mask_t'(1) << (FILTER_CHANNELS - 1);
    start();
    for (int round = 0; round < 3 * FILTER_CHANNELS; round++) begin
      send(key_of(4, 20 * round), round % FILTER_CHANNELS, NEUTRON, NO_FLAGS);
    end
    drain();
    phase_done("chains");
  endtask

  // Source and target at every spacing, with the target also the next source
  task automatic neighbors_apart();
    stop();
    default_settings();
    config_bus.rules.veto_channels = mask_t'(1) << 12;
    config_bus.rules.veto_window = 32'd30;
    config_bus.neighbors[8] = mask_t'(1) << 7;
    config_bus.neighbors[7] = mask_t'(1) << 8;
    start();
    for (int gap = 2; gap <= 6; gap++) begin
      restart();
      send(key_of(6, 0), 7, NEUTRON, NO_FLAGS, gap);
      send(key_of(6, 960), 8, NEUTRON, NO_FLAGS, gap);
      send(key_of(6, 1920), 7, NEUTRON, NO_FLAGS, gap);
      send(key_of(6, 2881), 8, NEUTRON, NO_FLAGS, gap);
      send(key_of(6, 2900), 12, NEUTRON, NO_FLAGS, gap);
      send(key_of(6, 2930), 8, NEUTRON, NO_FLAGS, gap);
      send(key_of(6, 2931), 7, NEUTRON, NO_FLAGS, gap);
    end
    drain();
    phase_done("neighbors apart");
  endtask

  // Order errors on a source, on a plain record and on a veto record
  task automatic order_error_cases();
    stop();
    default_settings();
    config_bus.neighbors[5] = mask_t'(1) << 4;
    config_bus.rules.veto_channels = mask_t'(1) << 15;
    config_bus.rules.veto_window = 32'd500;
    start();
    send(key_of(10, 5000), 4, NEUTRON, NO_FLAGS);
    send(key_of(10, 5010), 5, NEUTRON, NO_FLAGS);
    send(key_of(10, 4000), 4, NEUTRON, NO_FLAGS);
    send(key_of(10, 4500), 5, NEUTRON, NO_FLAGS);
    send(key_of(10, 4960), 5, NEUTRON, NO_FLAGS);
    send(key_of(10, 4961), 5, NEUTRON, NO_FLAGS);

    // A gamma out of order closes the window it does not reopen
    send(key_of(10, 6000), 4, NEUTRON, NO_FLAGS);
    send(key_of(10, 5990), 7, GAMMA, NO_FLAGS);
    send(key_of(10, 6000), 5, NEUTRON, NO_FLAGS);

    // The same on the veto deadline
    send(key_of(10, 7000), 15, NEUTRON, NO_FLAGS);
    send(key_of(10, 7001), 3, GAMMA, NO_FLAGS);
    send(key_of(10, 6999), 15, NEUTRON, NO_FLAGS);
    send(key_of(10, 7002), 3, GAMMA, NO_FLAGS);
    send(key_of(10, 7003), 14, GAMMA, NO_FLAGS);
    send(key_of(10, 7001), 3, GAMMA, NO_FLAGS);
    send(key_of(10, 7003), 3, GAMMA, NO_FLAGS);

    // Keys that differ in one half only
    restart();
    send(key_of(5, 0), 4, NEUTRON, NO_FLAGS);
    send(key_of(4, (64'd1 << LOW_BITS) - 1), 5, NEUTRON, NO_FLAGS);
    send(key_of(4, 10), 5, NEUTRON, NO_FLAGS);
    send(key_of(5, 0), 4, NEUTRON, NO_FLAGS);
    send(key_of(5, 10), 5, NEUTRON, NO_FLAGS);
    send(key_of(5, 9), 5, NEUTRON, NO_FLAGS);
    send(key_of(5, 9), 5, NEUTRON, NO_FLAGS);
    send(key_of(6, 9), 4, NEUTRON, NO_FLAGS);
    send(key_of(6, 9) - 1, 5, NEUTRON, NO_FLAGS);
    drain();
    phase_done("order errors");
  endtask

  // First records after ENABLE was set, with and without records between
  task automatic fresh_records();
    stop();
    default_settings();
    config_bus.neighbors[5] = mask_t'(1) << 4;
    config_bus.rules.veto_channels = mask_t'(1) << 15;
    start();
    send(key_of(11, 100), 4, NEUTRON, NO_FLAGS);
    send(key_of(11, 100), 15, NEUTRON, NO_FLAGS);
    restart();
    send(key_of(11, 110), 5, NEUTRON, NO_FLAGS);

    // A disabled record between them leaves no trace
    send(key_of(11, 200), 4, NEUTRON, NO_FLAGS);
    enable_level = 1'b0;
    send(key_of(11, 50), 4, NEUTRON, NO_FLAGS);
    enable_level = 1'b1;
    next_clock();
    send(key_of(11, 210), 5, NEUTRON, NO_FLAGS);
    send(key_of(11, 220), 5, NEUTRON, NO_FLAGS);

    // A fresh record out of order is no order error
    restart();
    send(key_of(11, 10), 4, NEUTRON, NO_FLAGS);
    send(key_of(11, 20), 5, NEUTRON, NO_FLAGS);
    drain();
    phase_done("fresh records");
  endtask

  // ENABLE cleared at every clock offset from a cross-talk record's arrival
  task automatic enable_offsets();
    for (int action = 1; action < 3; action++) begin
      stop();
      default_settings();
      config_bus.rules.xt_action = slk_filter_action_e'(action);
      config_bus.rules.veto_action = slk_filter_action_e'(action);
      config_bus.neighbors[5] = mask_t'(1) << 4;
      config_bus.rules.veto_channels = mask_t'(1) << 15;
      start();
      for (int length = 1; length <= 3; length += 2) begin
        for (int offset = -7; offset <= 6; offset++) begin
          key_t        base;
          int unsigned low;
          low  = 100_000 * (offset + 10) + 10_000 * length;
          base = key_of(12, 64'(low));
          for (int clock = -8; clock <= 10; clock++) begin
            enable_level = !(clock >= offset && clock < offset + length);
            case (clock)
              -6: arrive(make_record(base, 15, NEUTRON, NO_FLAGS));
              -4: arrive(make_record(base + 1, 4, NEUTRON, NO_FLAGS));
              -2: arrive(make_record(base + 2, 9, NEUTRON, NO_FLAGS));
              0: arrive(make_record(base + 10, 5, NEUTRON, NO_FLAGS));
              2: arrive(make_record(base + 20, 5, NEUTRON, NO_FLAGS));
              4: arrive(make_record(base + 30, 4, NEUTRON, NO_FLAGS));
              6: arrive(make_record(base + 40, 5, NEUTRON, NO_FLAGS));
              default: ;
            endcase
            next_clock();
          end
          enable_level = 1'b1;
          restart();
        end
      end
      drain();
    end

    // ENABLE set while a disabled record is in the judge
    stop();
    for (int offset = 2; offset <= L_JUDGE + 2; offset++) begin
      send(key_of(13, 1000 * offset), 4, NEUTRON, NO_FLAGS, offset);
      enable_level = 1'b1;
      send(key_of(13, 1000 * offset + 5), 5, NEUTRON, NO_FLAGS);
      send(key_of(13, 1000 * offset + 6), 4, NEUTRON, NO_FLAGS);
      send(key_of(13, 1000 * offset + 7), 5, NEUTRON, NO_FLAGS);
      stop();
    end
    start();
    phase_done("enable offsets");
  endtask

  // Veto records with each flag, veto records in a veto window, veto channels as neighbors
  task automatic veto_flags();
    stop();
    default_settings();
    config_bus.rules.veto_channels = (mask_t'(1) << 15) | (mask_t'(1) << 14);
    config_bus.rules.veto_window = 32'd1000;
    config_bus.neighbors[5] = (mask_t'(1) << 15) | (mask_t'(1) << 4);
    config_bus.neighbors[15] = mask_t'(1) << 4;
    start();
    for (int flag = 0; flag < FLAGS_BITS; flag++) begin
      restart();
      send(key_of(20, 1000), 15, NEUTRON, 16'(1) << flag);
      send(key_of(20, 1500), 3, NEUTRON, NO_FLAGS);
      send(key_of(20, 2000), 3, GAMMA, NO_FLAGS);
      send(key_of(20, 2001), 3, AMBIGUOUS, NO_FLAGS);
    end

    // A veto record inside the window passes unjudged and moves the deadline
    restart();
    send(key_of(21, 0), 15, NEUTRON, NO_FLAGS);
    send(key_of(21, 10), 14, GAMMA, NO_FLAGS);
    send(key_of(21, 1010), 3, GAMMA, NO_FLAGS);
    send(key_of(21, 1011), 3, GAMMA, NO_FLAGS);

    // A faulty veto record leaves the deadline where it was
    send(key_of(21, 2000), 15, NEUTRON, NO_FLAGS);
    send(key_of(21, 2500), 14, NEUTRON, 16'(1) << CHANNEL_FAULT_BIT);
    send(key_of(21, 3000), 3, GAMMA, NO_FLAGS);
    send(key_of(21, 3001), 3, GAMMA, NO_FLAGS);

    // A veto channel is neither source nor target
    send(key_of(21, 4000), 4, NEUTRON, NO_FLAGS);
    send(key_of(21, 4001), 15, NEUTRON, NO_FLAGS);
    send(key_of(21, 4002), 5, NEUTRON, NO_FLAGS);
    restart();
    send(key_of(21, 5000), 15, NEUTRON, 16'(1) << CHANNEL_FAULT_BIT);
    send(key_of(21, 5001), 5, NEUTRON, NO_FLAGS);
    drain();
    phase_done("veto flags");
  endtask

  // Both rules on one record under every pair of actions
  task automatic action_pairs();
    for (int crosstalk_action = 0; crosstalk_action < 3; crosstalk_action++) begin
      for (int veto_action = 0; veto_action < 3; veto_action++) begin
        key_t base;
        base = key_of(64'(30 + 3 * crosstalk_action + veto_action), 0);
        stop();
        default_settings();
        config_bus.rules.xt_action = slk_filter_action_e'(crosstalk_action);
        config_bus.rules.veto_action = slk_filter_action_e'(veto_action);
        config_bus.rules.xt_window = 32'd100;
        config_bus.rules.veto_window = 32'd200;
        config_bus.rules.veto_channels = mask_t'(1) << 15;
        config_bus.neighbors[5] = mask_t'(1) << 4;
        config_bus.neighbors[7] = mask_t'(1) << 4;
        start();
        send(base + 10, 4, NEUTRON, NO_FLAGS);
        send(base + 11, 15, NEUTRON, NO_FLAGS);
        send(base + 12, 5, NEUTRON, NO_FLAGS);
        send(base + 13, 7, NEUTRON, PILEUP);
        send(base + 14, 6, NEUTRON, NO_FLAGS);
        send(base + 15, 7, GAMMA, NO_FLAGS);
        send(base + 150, 5, NEUTRON, NO_FLAGS);
        send(base + 300, 5, NEUTRON, NO_FLAGS);
        send(base + 1000, 4, NEUTRON, NO_FLAGS);
        send(base + 1001, 5, NEUTRON, NO_FLAGS);
        drain();
      end
    end
    phase_done("action pairs");
  endtask

  // Reset with records at every stage of the judge
  task automatic mid_reset();
    stop();
    default_settings();
    config_bus.neighbors[5] = mask_t'(1) << 4;
    start();
    for (int delay = 0; delay <= L_JUDGE + 1; delay++) begin
      send(key_of(40, 100 * delay), 4, NEUTRON, NO_FLAGS);
      arrive(make_record(key_of(40, 100 * delay + 1), 5, NEUTRON, NO_FLAGS));
      wait_clocks(delay + 1);
      rst_n = 1'b0;
      wait_clocks(1 + delay % 2);
      rst_n = 1'b1;
      wait_clocks(2);
      send(key_of(40, 100 * delay + 2), 5, NEUTRON, NO_FLAGS);
      send(key_of(40, 100 * delay + 3), 5, NEUTRON, NO_FLAGS);
    end
    drain();
    phase_done("reset");
  endtask

  // Random settings, drawn only while the judge holds no enabled record
  task automatic random_settings();
    foreach (config_bus.neighbors[channel]) begin
      case (below(
          4
      ))
        0: config_bus.neighbors[channel] = '0;
        1: config_bus.neighbors[channel] = mask_t'(draw());
        2: config_bus.neighbors[channel] = mask_t'(draw() & draw());
        default: config_bus.neighbors[channel] = mask_t'(1) << below(FILTER_CHANNELS);
      endcase
    end
    case (below(
        4
    ))
      0: config_bus.rules.veto_channels = '0;
      1: config_bus.rules.veto_channels = mask_t'(draw() & draw() & draw());
      default: config_bus.rules.veto_channels = mask_t'(1) << below(FILTER_CHANNELS);
    endcase
    config_bus.rules.xt_action = slk_filter_action_e'(below(3));
    config_bus.rules.veto_action = slk_filter_action_e'(below(3));
    config_bus.rules.xt_window = random_window();
    config_bus.rules.veto_window = random_window();
    config_bus.rules.xt_source_class = below(3) == 0 ? 4'(draw()) : 4'h2;
    config_bus.rules.xt_target_class = below(3) == 0 ? 4'(draw()) : 4'h2;
    config_bus.rules.source_flag_reject = below(2) == 0 ? 16'h02E9 : 16'(draw() & draw());
    config_bus.rules.veto_flag_reject = below(2) == 0 ? 16'h0200 : 16'(draw() & draw());
  endtask

  function automatic logic [31:0] random_window();
    case (below(
        6
    ))
      0: return below(4);
      1: return below(100);
      2: return 32'd960;
      3: return below(40_000);
      4: return 32'(draw());
      default: return below(8) == 0 ? WINDOW_MAX : below(3000);
    endcase
  endfunction

  function automatic logic [15:0] random_flags();
    case (below(
        8
    ))
      0: return 16'(draw());
      1, 2: return 16'(1) << below(FLAGS_BITS);
      default: return NO_FLAGS;
    endcase
  endfunction

  function automatic logic [1:0] random_class();
    case (below(
        8
    ))
      0: return GAMMA;
      1: return 2'(below(4));
      default: return NEUTRON;
    endcase
  endfunction

  function automatic key_t random_start();
    case (below(
        4
    ))
      0: return key_of(64'(below(1 << 20)), (64'd1 << LOW_BITS) - 64'(below(50_000)));
      1: return {4'd0, 66'(draw())};
      2: return key_of((64'd1 << LOW_BITS) - 1 - 64'(below(4)), 64'(below(1 << 30)));
      default: return key_of(64'(below(1 << 30)), draw());
    endcase
  endfunction

  // One clock of random traffic, with ENABLE low for a few clocks now and then
  task automatic random_clock(inout int unsigned enable_low);
    next_clock();
    if (enable_low > 0) begin
      enable_low--;
    end else if (below(150) == 0) begin
      enable_low = 1 + below(5);
    end
    enable_level = enable_low == 0;
  endtask

  // Records two to four clocks apart against the reference
  task automatic random_traffic(input int unsigned count);
    key_t                   key;
    longint unsigned        step_scale;
    logic            [63:0] step;
    int unsigned            enable_low;
    stop();
    random_settings();
    start();
    key = random_start();
    enable_low = 0;
    for (int unsigned index = 0; index < count; index++) begin
      int unsigned gap;

      // New settings now and then, with ENABLE low and disabled records still in the judge
      if (index % EPOCH_RECORDS == EPOCH_RECORDS - 1) begin
        enable_level = 1'b0;
        next_clock();
        while (1) begin
          logic enabled_left;
          enabled_left = 1'b0;
          foreach (expected_q[entry]) enabled_left |= expected_q[entry].enabled;
          if (!enabled_left) break;
          if (below(3) == 0 && clock_now - last_arrival >= 2) begin
            arrive(make_record(key, below(FILTER_CHANNELS), random_class(), random_flags()));
          end
          next_clock();
        end
        random_settings();
        if (below(2) == 0) key = random_start();
        enable_low   = below(3);
        enable_level = enable_low == 0;
      end
      step_scale = longint'(config_bus.rules.xt_window) + 1;
      if (below(2) == 0) step_scale = longint'(config_bus.rules.veto_window) + 1;

      case (below(
          200
      )) inside
        [0 : 1]: begin
          step = below(2) == 0 ? 64'd1 : 64'(below(32'(step_scale % 100_000) + 2));
          key  = key - key_t'(step);
        end
        [2 : 29]: ;
        [30 : 129]: begin
          step = draw() % step_scale;
          key  = key + key_t'(step);
        end
        [130 : 189]: begin
          step = draw() % (4 * step_scale);
          key  = key + key_t'(step);
        end
        default: begin
          step = draw() & 64'hFF_FFFF_FFFF;
          key  = key + key_t'(step);
        end
      endcase
      while (clock_now - last_arrival < 2) random_clock(enable_low);
      arrive(make_record(key, below(FILTER_CHANNELS), random_class(), random_flags()));
      gap = 2 + below(3);
      repeat (gap) random_clock(enable_low);
      if (index % 10_000 == 9_999) phase_done("random (running)");
    end
    enable_level = 1'b1;
    drain();
    phase_done("random");
  endtask

  initial begin
    int seed;
    errors = 0;
    clock_now = 0;
    clock_count = 0;
    previous_reset = 1'b0;
    last_arrival = -1000;
    records_sent = 0;
    disabled_records = 0;
    crosstalk_records = 0;
    vetoed_records = 0;
    both_records = 0;
    dropped_records = 0;
    tagged_records = 0;
    order_errors = 0;
    source_order_errors = 0;
    fresh_closes = 0;
    window_end_hits = 0;
    window_end_misses = 0;
    veto_end_hits = 0;
    veto_end_misses = 0;
    veto_records = 0;
    chained_hits = 0;
    model_previous = '0;
    foreach (model_deadline[slot]) model_deadline[slot] = '0;
    model_reset();
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = 64'h9e37_79b9_7f4a_7c15 ^ 64'(seed);
    void'(draw());
    $display("filter judge unit test, seed %0d", seed);

    // Reset with the settings at their reset values
    rst_n = 1'b0;
    enable_level = 1'b0;
    fresh_level = 1'b1;
    arrival_pending = 1'b0;
    arrival_record = '0;
    arrival_enable = 1'b0;
    arrival_fresh = 1'b0;
    default_settings();
    record_bus.valid  = 1'b0;
    record_bus.record = '0;
    record_bus.fields = '0;
    record_bus.enable = 1'b0;
    record_bus.fresh  = 1'b0;
    repeat (RESET_CLOCKS) @(negedge clk);
    rst_n = 1'b1;
    wait_clocks(2);

    // Reset values, with a first record right after reset
    config_bus.neighbors[5] = mask_t'(1) << 4;
    enable_level = 1'b1;
    send(key_of(0, 960), 4, NEUTRON, NO_FLAGS);
    send(key_of(0, 1920), 5, NEUTRON, NO_FLAGS);
    drain();
    phase_done("reset settings");

    window_ends();
    zero_window();
    equal_keys();
    chains();
    neighbors_apart();
    order_error_cases();
    fresh_records();
    enable_offsets();
    veto_flags();
    action_pairs();
    mid_reset();
    random_traffic(RANDOM_RECORDS);

    // Every kind of outcome was seen
    if (crosstalk_records == 0 || vetoed_records == 0 || both_records == 0
        || dropped_records == 0 || tagged_records == 0 || disabled_records == 0) begin
      fail("some verdict never happened");
    end
    if (order_errors == 0 || source_order_errors == 0 || fresh_closes == 0 || chained_hits == 0) begin
      fail("no order error, order error on a source, fresh close or chain happened");
    end
    if (window_end_hits == 0 || window_end_misses == 0 || veto_end_hits == 0
        || veto_end_misses == 0) begin
      fail("a window end was never hit or missed by one");
    end
    if (errors == 0) begin
      $display(
          "PASS: filter judge, %0d clocks, %0d records, %0d cross-talk, %0d vetoed, %0d dropped",
          clock_count, records_sent, crosstalk_records, vetoed_records, dropped_records);
      $finish;
    end else begin
      $display("FAIL: filter judge, %0d errors", errors);
      $fatal(1, "filter judge unit test failed");
    end
  end

endmodule
