// Event processor and time base testbench

`timescale 1ns / 1ps

module slk_event_processor_tb;
  import slk_pkg::*;

  localparam int unsigned NUM_CHANNELS = NUM_CHANNELS_MAX;
  localparam int unsigned LATENCY = 7;
  localparam int unsigned LOOKUP_OFFSET = 3;
  localparam int unsigned MAX_EVENTS = 16384;
  localparam int unsigned MAX_CASES = 32;
  localparam int unsigned PREFIX_EVENTS = 400;
  localparam int unsigned TABLE_WORDS = 512;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam int unsigned REPORT_EVERY = 4000;
  localparam int unsigned RESET_CLOCKS = 5;
  localparam int unsigned DRAIN_CLOCKS = 40;
  localparam longint unsigned CLOCK_LIMIT = 2000000;
  localparam int unsigned HISTORY_W = 9;
  localparam int unsigned HISTORY = 1 << HISTORY_W;

  // Oldest time-stamp sample at the offer. With the round-robin wait and the stages before the
  // rebuild, the age there stays below L_REL, as it does in the block.
  localparam int unsigned AGE_MAX = L_REL - NUM_CHANNELS - 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Clock index, 0 in the first clock out of reset
  longint unsigned clock_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      clock_count <= 0;
    end else begin
      clock_count <= clock_count + 1;
    end
  end

  // Stimulus generator, alike on every simulator
  logic [31:0] random_state;
  int unsigned error_count = 0;

  function automatic logic [31:0] next_random();
    logic [31:0] state;
    state = random_state;
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    random_state = state;
    return state;
  endfunction

  task automatic report_error(input string message);
    error_count++;
    if (error_count <= ERROR_LIMIT) begin
      $display("ERROR: clock %0d %s", clock_count, message);
    end
  endtask

  // Units under test
  slk_event_if events[NUM_CHANNELS] ();
  slk_record_if records ();
  slk_table_if thresholds ();
  logic busy;
  slk_time_t processor_now;

  slk_event_processor #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_processor (
      .clk(clk),
      .rst_n(rst_n),
      .now(processor_now),
      .events(events),
      .records(records),
      .thresholds(thresholds),
      .busy(busy)
  );

  logic                 sync_in;
  logic                 sync_arm;
  logic      [TS_W-1:0] sync_value;
  logic                 run;
  logic                 idle;
  slk_time_t            now;
  logic                 sync_armed;
  logic                 sync_loaded;
  logic                 sync_missed;

  slk_timebase u_timebase (
      .clk(clk),
      .rst_n(rst_n),
      .sync_in(sync_in),
      .sync_arm(sync_arm),
      .sync_value(sync_value),
      .run(run),
      .idle(idle),
      .now(now),
      .sync_armed(sync_armed),
      .sync_loaded(sync_loaded),
      .sync_missed(sync_missed)
  );

  // Give the processor the time base moved by a per-pass offset, so passes cross the carry
  // out of the low half and the 64-bit wrap
  slk_time_t now_offset;

  assign processor_now = now + now_offset;

  // Channel ports as plain arrays
  logic       [NUM_CHANNELS-1:0] offer_valid;
  slk_event_t                    offer_payload[NUM_CHANNELS];
  logic       [NUM_CHANNELS-1:0] offer_ready;

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_channel
    assign events[channel].valid = offer_valid[channel];
    assign events[channel].payload = offer_payload[channel];
    assign offer_ready[channel] = events[channel].ready;
  end

  // Vectors
  int                 event_count;
  int unsigned        event_channel  [ MAX_EVENTS];
  int                 event_short    [ MAX_EVENTS];
  int                 event_tail     [ MAX_EVENTS];
  int                 event_total    [ MAX_EVENTS];
  int unsigned        event_flags    [ MAX_EVENTS];
  int unsigned        expect_ratio   [ MAX_EVENTS];
  int unsigned        expect_bin     [ MAX_EVENTS];
  int unsigned        expect_class   [ MAX_EVENTS];
  int unsigned        expect_flags   [ MAX_EVENTS];
  int unsigned        bin_base_value;
  logic        [31:0] table_word     [TABLE_WORDS];

  // Open a vector file or stop
  function automatic int open_vector(input string directory, input string name);
    int handle;
    handle = $fopen({directory, "/", name}, "r");
    if (handle == 0) begin
      $display("FAIL: cannot open %s/%s", directory, name);
      $fatal(1, "missing vector file");
    end
    return handle;
  endfunction

  task automatic load_vectors(input string directory);
    int events_file;
    int expected_file;
    int tables_file;
    int fields;
    int low;
    int high;
    tables_file = open_vector(directory, "tables.txt");
    fields = $fscanf(tables_file, "%d\n", bin_base_value);
    if (fields != 1) $fatal(1, "FAIL: tables.txt has no bin base");
    for (int word = 0; word < TABLE_WORDS; word++) begin
      fields = $fscanf(tables_file, "%d %d\n", low, high);
      if (fields != 2) $fatal(1, "FAIL: tables.txt line %0d unparsed", word + 2);
      table_word[word] = {16'(high), 16'(low)};
    end
    $fclose(tables_file);

    events_file   = open_vector(directory, "events.txt");
    expected_file = open_vector(directory, "expected.txt");
    event_count   = 0;
    while (!$feof(
        events_file
    )) begin
      fields = $fscanf(
          events_file,
          "%d %d %d %d %d\n",
          event_channel[event_count],
          event_short[event_count],
          event_tail[event_count],
          event_total[event_count],
          event_flags[event_count]
      );
      if (fields <= 0) break;
      if (fields != 5 || event_channel[event_count] >= NUM_CHANNELS) begin
        $fatal(1, "FAIL: events.txt line %0d unparsed", event_count + 1);
      end
      fields = $fscanf(
          expected_file,
          "%d %d %d %d\n",
          expect_ratio[event_count],
          expect_bin[event_count],
          expect_class[event_count],
          expect_flags[event_count]
      );
      if (fields != 4) $fatal(1, "FAIL: expected.txt line %0d unparsed", event_count + 1);
      event_count++;
      if (event_count == MAX_EVENTS) $fatal(1, "FAIL: more than %0d events", MAX_EVENTS);
    end
    $fclose(events_file);
    $fclose(expected_file);
    if (event_count == 0) $fatal(1, "FAIL: events.txt is empty");
    $display("vectors: %0d events, bin base %0d, from %s", event_count, bin_base_value, directory);
  endtask

  // Case list
  int    case_count;
  string case_name [MAX_CASES];

  task automatic load_cases(input string directory);
    int list_file;
    int fields;
    string name;
    list_file  = open_vector(directory, "cases.txt");
    case_count = 0;
    while (!$feof(
        list_file
    )) begin
      fields = $fscanf(list_file, "%s\n", name);
      if (fields <= 0) break;
      if (case_count == MAX_CASES) $fatal(1, "FAIL: more than %0d cases", MAX_CASES);
      case_name[case_count] = name;
      case_count++;
    end
    $fclose(list_file);
    if (case_count == 0) $fatal(1, "FAIL: cases.txt is empty");
  endtask

  // Traffic state
  typedef enum int {
    PASS_BEFORE_SWAP,
    PASS_STEADY,
    PASS_SWAP
  } pass_kind_e;

  pass_kind_e                   pass_kind;
  int unsigned                  pass_serial;
  int                           pass_limit;
  int unsigned                  offer_load;
  logic                         traffic_on;
  int                           next_event     [NUM_CHANNELS];
  int unsigned                  offered_id     [NUM_CHANNELS];
  int unsigned                  wait_clocks    [NUM_CHANNELS];
  longint                       accept_clock   [  MAX_EVENTS];
  slk_time_t                    stamp_ts       [  MAX_EVENTS];
  logic            [FRAC_W-1:0] stamp_frac     [  MAX_EVENTS];
  int unsigned                  taken          [NUM_CHANNELS] [$];
  logic                         received       [  MAX_EVENTS];
  int unsigned                  accepted_total;
  int unsigned                  received_total;
  longint                       swap_clock;
  logic                         swap_seen;
  logic                         bank_before;
  logic                         bank_after;
  int unsigned                  bank_records   [           2];

  // The processor's time of recent clocks and the first clock of its steady count
  slk_time_t                    now_history    [     HISTORY];
  longint unsigned              steady_since;

  // Next event of a channel in this pass, or -1
  function automatic int find_next(input int channel, input int start);
    for (int index = start; index < pass_limit; index++) begin
      if (event_channel[index] == channel) return index;
    end
    return -1;
  endfunction

  function automatic logic channel_done(input int channel);
    return next_event[channel] < 0 && !offer_valid[channel];
  endfunction

  // Drive events and watch the handshakes
  always @(posedge clk) begin
    if (!rst_n) begin
      offer_valid <= '0;
      steady_since = 0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        wait_clocks[channel] = 0;
      end
    end else begin
      // Note the time of this clock before any offer reads it
      if (clock_count > 0
          && processor_now != now_history[HISTORY_W'(clock_count - 1)] + slk_time_t'(1)) begin
        steady_since = clock_count;
      end
      now_history[clock_count[HISTORY_W-1:0]] = processor_now;

      if ($countones(offer_ready) > 1) begin
        report_error($sformatf("%0d grants in one clock", $countones(offer_ready)));
      end
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        logic keep;
        keep = 1'b0;
        if (offer_ready[channel] && !offer_valid[channel]) begin
          report_error($sformatf("grant to channel %0d without a request", channel));
        end
        if (offer_valid[channel] && offer_ready[channel]) begin
          accept_clock[offered_id[channel]] = longint'(clock_count);
          taken[channel].push_back(offered_id[channel]);
          accepted_total++;
          wait_clocks[channel] = 0;
        end else if (offer_valid[channel]) begin
          keep = 1'b1;
          wait_clocks[channel]++;
          if (wait_clocks[channel] == NUM_CHANNELS) begin
            report_error($sformatf("channel %0d waited %0d clocks", channel, NUM_CHANNELS));
          end
        end
        if (!keep) begin
          if (traffic_on && next_event[channel] >= 0 && (next_random() % 100) < offer_load) begin
            int index;
            int unsigned id;
            longint unsigned age_limit;
            longint unsigned sample_clock;
            slk_event_t payload;
            index = next_event[channel];
            id = index;
            age_limit = clock_count - steady_since;
            if (age_limit > {32'd0, AGE_MAX}) age_limit = {32'd0, AGE_MAX};
            sample_clock = clock_count - {32'd0, next_random()} % (age_limit + 64'd1);
            stamp_ts[id] = now_history[sample_clock[HISTORY_W-1:0]];
            stamp_frac[id] = FRAC_W'(next_random());
            received[id] = 1'b0;
            payload.stamp.tick = slk_tick_t'(sample_clock);
            payload.stamp.frac = stamp_frac[id];
            payload.short_sum = SUM_W'(event_short[index]);
            payload.tail_sum = SUM_W'(event_tail[index]);
            payload.total_sum = SUM_W'(event_total[index]);
            payload.flags = FLAG_W'(event_flags[index]);
            offer_payload[channel] <= payload;
            offer_valid[channel]   <= 1'b1;
            offered_id[channel] = id;
            next_event[channel] = find_next(channel, index + 1);
          end else begin
            offer_valid[channel]   <= 1'b0;
            offer_payload[channel] <= 'x;
          end
        end
      end
    end
  end

  // Check every record
  always @(posedge clk) begin
    if (rst_n && thresholds.swap) begin
      swap_clock = longint'(clock_count);
      swap_seen  = 1'b1;
    end
    if (rst_n && records.valid) begin
      slk_record_t record;
      int unsigned id;
      int          pass;
      int          index;
      int unsigned class_wanted;
      logic        bank_wanted;
      record = records.payload;
      pass   = int'(pass_serial);
      if (taken[record.channel].size() == 0) begin
        id = MAX_EVENTS;
      end else begin
        id = taken[record.channel].pop_front();
      end
      index = int'(id);
      if (index >= pass_limit) begin
        report_error($sformatf("record of channel %0d for no event taken", record.channel));
      end else if (received[id] !== 1'b0) begin
        report_error($sformatf("second record of event %0d", index));
      end else begin
        received[id] = 1'b1;
        received_total++;
        bank_records[record.bank]++;
        class_wanted = (pass_kind == PASS_BEFORE_SWAP) ? int'(CLASS_INVALID) : expect_class[index];
        if (pass_kind == PASS_SWAP && swap_seen
            && accept_clock[id] + longint'(LOOKUP_OFFSET) > swap_clock) begin
          bank_wanted = bank_after;
        end else begin
          bank_wanted = bank_before;
        end
        if (longint'(clock_count) - accept_clock[id] != longint'(LATENCY)) begin
          report_error($sformatf(
                       "event %0d pass %0d left after %0d clocks",
                       index,
                       pass,
                       longint'(clock_count) - accept_clock[id]
                       ));
        end
        if (record.stamp.ts != stamp_ts[id] || record.stamp.frac != stamp_frac[id]) begin
          report_error($sformatf(
                       "event %0d pass %0d: time stamp %h fraction %0d, expected %h %0d",
                       index,
                       pass,
                       record.stamp.ts,
                       record.stamp.frac,
                       stamp_ts[id],
                       stamp_frac[id]
                       ));
        end
        if (int'(record.channel) != event_channel[index]
            || record.short_sum != SUM_W'(event_short[index])
            || record.tail_sum != SUM_W'(event_tail[index])
            || record.total_sum != SUM_W'(event_total[index])) begin
          report_error($sformatf("event %0d pass %0d fields changed", index, pass));
        end
        if (int'(record.ratio) != expect_ratio[index] || int'(record.bin) != expect_bin[index]
            || int'(record.class_code) != class_wanted || int'(record.flags) != expect_flags[index]
            || record.bank != bank_wanted) begin
          report_error($sformatf(
                       "event %0d pass %0d (tail %0d total %0d): ratio %0d bin %0d class %0d flags %h bank %0d, expected %0d %0d %0d %h %0d",
                       index,
                       pass,
                       event_tail[index],
                       event_total[index],
                       record.ratio,
                       record.bin,
                       record.class_code,
                       record.flags,
                       record.bank,
                       expect_ratio[index],
                       expect_bin[index],
                       class_wanted,
                       expect_flags[index],
                       bank_wanted
                       ));
        end
        if (received_total % REPORT_EVERY == 0) begin
          $display("progress: %0d records checked, %0d errors", received_total, error_count);
        end
      end
    end
  end

  // Check host reads one clock after the request
  logic        read_pending;
  logic [31:0] read_wanted;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
    end else begin
      if (read_pending && thresholds.read_data !== read_wanted) begin
        report_error($sformatf("host read %h, expected %h", thresholds.read_data, read_wanted));
      end
      read_pending <= thresholds.request && !thresholds.write;
      read_wanted  <= table_word[thresholds.address];
    end
  end

  // Host port transfers
  task automatic host_access(input logic write, input int unsigned address);
    @(posedge clk);
    thresholds.request <= 1'b1;
    thresholds.write <= write;
    thresholds.address <= THRESHOLD_ADDR_W'(address);
    thresholds.write_data <= table_word[address];
  endtask

  task automatic host_idle();
    @(posedge clk);
    thresholds.request <= 1'b0;
    thresholds.write   <= 1'b0;
  endtask

  task automatic load_table();
    for (int word = 0; word < TABLE_WORDS; word++) begin
      host_access(1'b1, word);
    end
    for (int word = 0; word < TABLE_WORDS; word++) begin
      host_access(1'b0, word);
    end
    host_idle();
  endtask

  task automatic swap_banks();
    @(posedge clk);
    thresholds.swap <= 1'b1;
    @(posedge clk);
    thresholds.swap <= 1'b0;
  endtask

  // Start a pass at plain time, or a little before the low half carries, or before the wrap
  task automatic move_time_base();
    slk_time_t start;
    logic [31:0] high;
    logic [31:0] lead;
    high = 32'd1 + next_random() % 8;
    lead = next_random() % 256;
    case (pass_serial % 3)
      0: start = now;
      1: start = {high, 32'd0} - {32'd0, lead};
      default: start = '0 - {32'd0, lead};
    endcase
    now_offset = start - now;
    $display("pass %0d starts at time %h", pass_serial, start);
  endtask

  // Run one pass over the first limit events
  task automatic run_pass(input pass_kind_e kind, input int limit, input int unsigned load);
    @(negedge clk);
    accepted_total = 0;
    received_total = 0;
    swap_seen = 1'b0;
    bank_before = thresholds.active_bank;
    bank_after = !thresholds.active_bank;
    bank_records[0] = 0;
    bank_records[1] = 0;
    pass_serial++;
    pass_kind  = kind;
    pass_limit = limit;
    offer_load = load;
    move_time_base();
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      next_event[channel] = find_next(channel, 0);
    end
    traffic_on = 1'b1;
  endtask

  task automatic finish_pass(input string name, input int limit);
    logic done;
    done = 1'b0;
    while (!done) begin
      @(negedge clk);
      done = 1'b1;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (!channel_done(channel)) done = 1'b0;
      end
      if (clock_count > CLOCK_LIMIT) $fatal(1, "FAIL: time-out in %s", name);
    end
    traffic_on = 1'b0;
    repeat (DRAIN_CLOCKS) @(negedge clk);
    if (busy !== 1'b0) report_error("busy after the pipeline drained");
    if (received_total != limit || accepted_total != limit) begin
      report_error(
          $sformatf(
          "%s: %0d events, %0d accepted, %0d records", name, limit, accepted_total, received_total
          ));
    end
    $display("%s: %0d records checked, %0d errors so far", name, received_total, error_count);
  endtask

  // Offer an event on every channel at once and check the grant order
  task automatic burst_check();
    logic [NUM_CHANNELS-1:0] seen;
    seen = '0;
    @(negedge clk);
    pass_serial++;
    pass_kind   = PASS_STEADY;
    bank_before = thresholds.active_bank;
    pass_limit  = event_count;
    offer_load  = 100;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      next_event[channel] = find_next(channel, 0);
      if (next_event[channel] < 0) $fatal(1, "FAIL: channel %0d has no event", channel);
    end
    traffic_on = 1'b1;
    @(negedge clk);
    traffic_on = 1'b0;
    if (offer_valid !== '1) report_error("burst did not offer on every channel");
    for (int clock = 0; clock < NUM_CHANNELS; clock++) begin
      if ($countones(offer_ready) != 1 || (offer_ready & seen) != '0) begin
        report_error($sformatf("burst clock %0d: grant %b after %b", clock, offer_ready, seen));
      end
      seen = seen | offer_ready;
      @(negedge clk);
    end
    if (seen !== '1) report_error($sformatf("burst granted only %b", seen));
    repeat (DRAIN_CLOCKS) @(negedge clk);
    $display("burst: all %0d channels granted in %0d clocks", NUM_CHANNELS, NUM_CHANNELS);
  endtask

  // Time base reference, clock by clock
  logic        [2:0] sampled_history;
  slk_time_t         model_now;
  logic              model_armed;
  logic              model_loaded;
  logic              model_missed;
  int unsigned       loads_seen;
  int unsigned       misses_seen;

  always @(posedge clk) begin
    logic rise;
    logic load;
    if (!rst_n) begin
      sampled_history = '0;
      model_now = '0;
      model_armed = 1'b0;
      model_loaded = 1'b0;
      model_missed = 1'b0;
    end else begin
      if (now !== model_now || sync_armed !== model_armed || sync_loaded !== model_loaded
          || sync_missed !== model_missed) begin
        report_error($sformatf(
                     "time base now %0d armed %b loaded %b missed %b, expected %0d %b %b %b",
                     now,
                     sync_armed,
                     sync_loaded,
                     sync_missed,
                     model_now,
                     model_armed,
                     model_loaded,
                     model_missed
                     ));
      end
      loads_seen += sync_loaded;
      misses_seen += sync_missed;
      rise = sampled_history[1] && !sampled_history[2];
      load = model_armed && rise && !run && idle;
      model_loaded = load;
      model_missed = model_armed && rise && !load;
      model_now = load ? slk_time_t'(sync_value) + 3 : model_now + 1;
      model_armed = sync_arm || (model_armed && !rise);
      sampled_history = {sampled_history[1:0], sync_in};
    end
  end

  // Raise sync_in in the middle of a clock and hold it a while
  task automatic sync_edge(input int unsigned high_clocks);
    @(negedge clk);
    sync_in = 1'b1;
    repeat (high_clocks) @(negedge clk);
    sync_in = 1'b0;
    repeat (6) @(negedge clk);
  endtask

  task automatic arm();
    @(posedge clk);
    sync_arm <= 1'b1;
    @(posedge clk);
    sync_arm <= 1'b0;
  endtask

  task automatic expect_sync(input string name, input int unsigned loads,
                             input int unsigned misses);
    if (loads_seen != loads || misses_seen != misses) begin
      report_error($sformatf(
                   "sync %s: %0d loads and %0d misses, expected %0d and %0d",
                   name,
                   loads_seen,
                   misses_seen,
                   loads,
                   misses
                   ));
    end
    $display("sync %s: %0d loads, %0d misses, now %0d", name, loads_seen, misses_seen, now);
  endtask

  task automatic time_base_checks();
    loads_seen  = 0;
    misses_seen = 0;
    @(negedge clk);
    if (now !== '0 || clock_count != 0) report_error("now is not 0 in clock 0");
    repeat (10) @(posedge clk);

    sync_edge(3);
    expect_sync("edge while unarmed", 0, 0);

    sync_value <= 48'h1234_5678_9ABC;
    arm();
    sync_edge(4);
    expect_sync("load while idle", 1, 0);
    sync_edge(4);
    expect_sync("second edge of one arm", 1, 0);

    arm();
    idle <= 1'b0;
    sync_edge(4);
    idle <= 1'b1;
    expect_sync("edge while busy", 1, 1);
    sync_edge(4);
    expect_sync("edge after a missed arm", 1, 1);

    arm();
    run <= 1'b1;
    sync_edge(2);
    run <= 1'b0;
    expect_sync("edge while running", 1, 2);

    // Hold idle high only in the decision clock, then only outside it
    sync_value <= 48'hFFFF_FFFF_0000;
    arm();
    idle <= 1'b0;
    @(negedge clk);
    sync_in = 1'b1;
    @(posedge clk);
    @(posedge clk);
    idle <= 1'b1;
    @(posedge clk);
    idle <= 1'b0;
    repeat (4) @(negedge clk);
    sync_in = 1'b0;
    idle <= 1'b1;
    repeat (6) @(negedge clk);
    expect_sync("idle only in the decision clock", 2, 2);

    arm();
    @(negedge clk);
    sync_in = 1'b1;
    @(posedge clk);
    @(posedge clk);
    idle <= 1'b0;
    @(posedge clk);
    idle <= 1'b1;
    repeat (4) @(negedge clk);
    sync_in = 1'b0;
    repeat (6) @(negedge clk);
    expect_sync("busy only in the decision clock", 2, 3);
  endtask

  // Sequence
  initial begin
    string directory;
    int unsigned seed;
    logic bank_wanted;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%s", directory)) directory = "build/test/processor/vectors";
    random_state = 32'h9E37_79B9 ^ seed;
    if (random_state == 0) random_state = 1;
    $display("processor testbench: seed %0d", seed);
    load_cases(directory);

    traffic_on  = 1'b0;
    pass_serial = 0;
    pass_kind   = PASS_BEFORE_SWAP;
    pass_limit  = 0;
    offer_load  = 0;
    swap_seen   = 1'b0;
    swap_clock  = 0;
    bank_before = 1'b0;
    bank_after  = 1'b0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      next_event[channel] = -1;
    end
    thresholds.request = 1'b0;
    thresholds.write = 1'b0;
    thresholds.address = '0;
    thresholds.write_data = '0;
    thresholds.swap = 1'b0;
    thresholds.bin_base = '0;
    now_offset = '0;
    sync_in = 1'b0;
    sync_arm = 1'b0;
    sync_value = '0;
    run = 1'b0;
    idle = 1'b1;

    repeat (RESET_CLOCKS) @(posedge clk);
    rst_n <= 1'b1;

    $display("phase: time base");
    time_base_checks();

    for (int case_index = 0; case_index < case_count; case_index++) begin
      $display("case %s", case_name[case_index]);
      load_vectors({directory, "/", case_name[case_index]});
      @(negedge clk);
      thresholds.bin_base = BIN_BASE_W'(bin_base_value);

      // Send some events before the first swap
      if (case_index == 0) begin
        if (thresholds.bank_valid !== 1'b0 || thresholds.active_bank !== 1'b0) begin
          report_error("bank state after reset");
        end
        run_pass(PASS_BEFORE_SWAP, (event_count < PREFIX_EVENTS) ? event_count : PREFIX_EVENTS, 60);
        finish_pass("before the first swap",
                    (event_count < PREFIX_EVENTS) ? event_count : PREFIX_EVENTS);
      end

      // Fill the inactive bank, read it back and swap
      bank_wanted = !thresholds.active_bank;
      load_table();
      swap_banks();
      @(negedge clk);
      if (thresholds.bank_valid !== 1'b1 || thresholds.active_bank !== bank_wanted) begin
        report_error("bank state after a swap");
      end

      if (case_index == 0) begin
        burst_check();
      end

      run_pass(PASS_STEADY, event_count, 100);
      finish_pass("every channel requesting in every clock", event_count);

      // Refill the other bank under random traffic and swap in the middle
      run_pass(PASS_SWAP, event_count, 20 + next_random() % 80);
      load_table();
      repeat (next_random() % 64) @(posedge clk);
      swap_banks();
      finish_pass("random traffic with a swap", event_count);
      $display("swap under traffic: %0d records from bank %0d, then %0d from bank %0d",
               bank_records[bank_before], bank_before, bank_records[bank_after], bank_after);
      if (event_count > 2 * (TABLE_WORDS + 64) && (bank_records[0] == 0 || bank_records[1] == 0))
      begin
        report_error("swap did not split the pass");
      end
    end

    if (error_count == 0) begin
      $display("PASS processor and time base, seed %0d, %0d clocks", seed, clock_count);
      $finish;
    end else begin
      $display("FAIL processor and time base, seed %0d, %0d errors", seed, error_count);
      $fatal(1, "processor testbench failed");
    end
  end

  // Stop a hung run
  always @(posedge clk) begin
    if (clock_count > CLOCK_LIMIT) begin
      $display("FAIL: time-out after %0d clocks", clock_count);
      $fatal(1, "time-out");
    end
  end

endmodule
