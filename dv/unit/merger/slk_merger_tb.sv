// Event merger unit testbench

`timescale 1ns / 1ps

module slk_merger_tb;
  import slk_pkg::*;

  localparam int unsigned NUM_CHANNELS = 16;
  localparam int unsigned DEPTH = RECORD_DEPTH;
  localparam int unsigned L_RELEASE = L_REL;
  localparam int unsigned MIN_SPACING = 17;
  localparam int unsigned MODEL_DEPTH = 16;
  localparam int unsigned OUTPUT_SLACK = 2;
  localparam int unsigned DRAIN_LIMIT = 8000;
  localparam int unsigned ERROR_LIMIT = 100;

  localparam int unsigned READY_HIGH = 0;
  localparam int unsigned READY_RANDOM = 1;
  localparam int unsigned READY_STALLS = 2;
  localparam int unsigned READY_LOW = 3;

  typedef logic [TIME_W-1:0] time_t;

  localparam time_t RELEASE_TIME = time_t'(L_RELEASE);
  localparam time_t SPACING_TIME = time_t'(MIN_SPACING);

  logic clk;
  logic rst_n;
  time_t now;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [BEAT_W-1:0] m_axis_tdata;
  logic m_axis_tlast;
  logic drop_valid;
  logic [CHANNEL_W-1:0] drop_channel;
  logic sent_valid;
  logic [CHANNEL_W-1:0] sent_channel;
  slk_class_e sent_class;
  logic sent_pileup;
  logic empty;

  slk_record_if record_bus ();

  slk_merger #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .DEPTH(DEPTH),
      .TIME_WIDTH(TIME_W),
      .L_RELEASE(L_RELEASE)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .now(now),
      .record_in(record_bus),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .drop_valid(drop_valid),
      .drop_channel(drop_channel),
      .sent_valid(sent_valid),
      .sent_channel(sent_channel),
      .sent_class(sent_class),
      .sent_pileup(sent_pileup),
      .empty(empty)
  );

  // Clock of 2 ns
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Test state
  int errors;
  bit verdict_given = 1'b0;
  logic [63:0] random_state;
  int ready_mode;
  int stall_left;
  logic stall_level;
  logic [NUM_CHANNELS-1:0] arrived;
  time_t last_arrival_ts[NUM_CHANNELS];
  longint unsigned clock_count;
  int arrivals;
  int drops;
  int sends;
  int phase_sends;
  longint unsigned mark_send_clock;
  longint unsigned first_beat_clock;
  longint unsigned last_done_clock;
  time_t first_beat_now;
  int latency_checked;
  int latency_worst;

  // Reference model of the queues
  logic [RECORD_W-1:0] model_record[NUM_CHANNELS][MODEL_DEPTH];
  int model_head[NUM_CHANNELS];
  int model_count[NUM_CHANNELS];
  logic model_loss[NUM_CHANNELS];
  logic pending_valid;
  logic [RECORD_W-1:0] pending_record;
  int pending_channel;
  logic [BEAT_W-1:0] first_beat;
  logic first_seen;
  logic last_valid;
  time_t last_ts;
  int last_frac;
  int last_channel;

  // Report a mismatch
  task automatic fail(input string message);
    errors++;
    $display("ERROR at clock %0d: %s", clock_count, message);
    if (errors >= ERROR_LIMIT) begin
      verdict_given = 1'b1;
      $display("FAIL: merger, stopped after %0d errors", errors);
      $fatal(1, "merger unit test failed");
    end
  endtask

  // Draw from a xorshift generator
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

  // Pack a record from the layout
  function automatic logic [RECORD_W-1:0] pack(input slk_record_t record);
    logic [RECORD_W-1:0] bits;
    bits = '0;
    bits[47:0] = record.stamp.ts[47:0];
    bits[53:48] = record.stamp.frac;
    bits[59:56] = record.channel;
    bits[79:64] = record.ratio;
    bits[84:80] = record.bin;
    bits[86:85] = record.class_code;
    bits[87] = record.bank;
    bits[103:88] = record.flags;
    bits[127:112] = record.stamp.ts[63:48];
    bits[159:128] = {{8{record.short_sum[SUM_W-1]}}, record.short_sum};
    bits[191:160] = {{8{record.tail_sum[SUM_W-1]}}, record.tail_sum};
    bits[223:192] = {{8{record.total_sum[SUM_W-1]}}, record.total_sum};
    return bits;
  endfunction

  function automatic time_t bits_ts(input logic [RECORD_W-1:0] bits);
    return {bits[127:112], bits[47:0]};
  endfunction

  // Key order: time stamp by serial arithmetic, then fraction, then channel
  function automatic logic key_before(input time_t a_ts, input int a_frac, input int a_channel,
                                      input time_t b_ts, input int b_frac, input int b_channel);
    time_t difference;
    difference = a_ts - b_ts;
    if (a_ts != b_ts) return difference[63];
    if (a_frac != b_frac) return a_frac < b_frac;
    return a_channel < b_channel;
  endfunction

  // Pick TREADY for the next clock
  function automatic logic next_ready();
    case (ready_mode)
      READY_HIGH: return 1'b1;
      READY_RANDOM: return below(2) == 0;
      READY_STALLS: begin
        if (stall_left == 0) begin
          stall_level = !stall_level;
          stall_left  = stall_level ? 1 + below(60) : 1 + below(400);
        end
        stall_left--;
        return stall_level;
      end
      default: return 1'b0;
    endcase
  endfunction

  // Build a record for one channel at a given age
  function automatic slk_record_t make_record(input int channel, input time_t ts, input int frac);
    slk_record_t record;
    logic [63:0] bits;
    bits = draw();
    record = '0;
    record.stamp.ts = ts;
    record.stamp.frac = FRAC_W'(frac);
    record.channel = CHANNEL_W'(channel);
    record.ratio = bits[15:0];
    record.bin = bits[20:16];
    record.class_code = slk_class_e'(bits[22:21]);
    record.bank = bits[23];
    record.flags = bits[39:24];
    bits = draw();
    record.short_sum = bits[23:0];
    record.tail_sum = bits[47:24];
    bits = draw();
    record.total_sum = bits[23:0];
    return record;
  endfunction

  // Latest time stamp a channel may use now, respecting its spacing
  function automatic logic channel_ready(input int channel, output time_t oldest_age);
    time_t earliest;
    time_t headroom;
    oldest_age = RELEASE_TIME - 1;
    if (!arrived[channel]) return 1'b1;
    earliest = last_arrival_ts[channel] + time_t'(MIN_SPACING);
    headroom = now - earliest;
    if (headroom[63]) return 1'b0;
    if (headroom < oldest_age) oldest_age = headroom;
    return 1'b1;
  endfunction

  // Drive one clock of inputs
  task automatic drive(input logic valid, input slk_record_t record);
    @(negedge clk);
    now = now + 1;
    record_bus.valid = valid;
    record_bus.payload = record;
    m_axis_tready = next_ready();
    if (valid) begin
      arrived[record.channel] = 1'b1;
      last_arrival_ts[record.channel] = record.stamp.ts;
    end
  endtask

  task automatic idle(input int clocks);
    for (int clock = 0; clock < clocks; clock++) drive(1'b0, '0);
  endtask

  // Random arrivals for a number of clocks
  task automatic traffic(input int clocks, input int percent, input int mode);
    slk_record_t record;
    time_t oldest_age;
    int channel;
    ready_mode = mode;
    for (int clock = 0; clock < clocks; clock++) begin
      channel = below(NUM_CHANNELS);
      if (below(100) < percent && channel_ready(channel, oldest_age)) begin
        record = make_record(channel, now + 1 - time_t'(below(int'(oldest_age) + 1)), below(64));
        drive(1'b1, record);
      end else begin
        drive(1'b0, '0);
      end
    end
  endtask

  // Empty the merger with TREADY high
  task automatic drain();
    int waited;
    int held;
    ready_mode = READY_HIGH;
    waited = 0;
    do begin
      drive(1'b0, '0);
      waited++;
      held = 0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) held += model_count[channel];
    end while ((held != 0 || !empty || pending_valid) && waited < DRAIN_LIMIT);
    idle(4);
    if (held != 0) fail($sformatf("%0d records never left the merger", held));
    if (!empty) fail("empty low after the drain");
  endtask

  // Start a phase from reset at a given time
  task automatic restart(input time_t start);
    @(negedge clk);
    rst_n = 1'b0;
    record_bus.valid = 1'b0;
    m_axis_tready = 1'b1;
    now = start;
    arrived = '0;
    stall_left = 0;
    stall_level = 1'b0;
    idle(3);
    @(negedge clk);
    rst_n = 1'b1;
    now   = now + 1;
  endtask

  // Scoreboard
  always @(posedge clk) begin
    clock_count++;
    if (!rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        model_head[channel]  = 0;
        model_count[channel] = 0;
        model_loss[channel]  = 1'b0;
      end
      pending_valid = 1'b0;
      first_seen = 1'b0;
      last_valid = 1'b0;
      if (m_axis_tvalid) fail("TVALID during reset");
    end else begin
      check_drop();
      check_output();
      if (record_bus.valid) begin
        arrivals++;
        pending_valid   = 1'b1;
        pending_channel = int'(record_bus.payload.channel);
        pending_record  = pack(record_bus.payload);
      end
    end
  end

  // Settle the previous arrival from the drop report
  task automatic check_drop();
    int held;
    int slot;
    if (!pending_valid) begin
      if (drop_valid) fail("drop reported without an arrival");
      return;
    end
    pending_valid = 1'b0;
    held = model_count[pending_channel];
    if (drop_valid) begin
      drops++;
      if (drop_channel != CHANNEL_W'(pending_channel)) begin
        fail($sformatf("drop names channel %0d, arrival was on %0d", drop_channel, pending_channel
             ));
      end
      if (held < DEPTH) fail($sformatf("drop on channel %0d holding %0d", pending_channel, held));
      model_loss[pending_channel] = 1'b1;
    end else begin
      if (held > DEPTH + OUTPUT_SLACK - 1) begin
        fail($sformatf("channel %0d accepted a record while holding %0d", pending_channel, held));
      end
      if (model_loss[pending_channel]) pending_record[REC_FLAGS_LSB+FLAG_AFTER_LOSS] = 1'b1;
      model_loss[pending_channel] = 1'b0;
      slot = (model_head[pending_channel] + held) % MODEL_DEPTH;
      model_record[pending_channel][slot] = pending_record;
      model_count[pending_channel] = held + 1;
    end
  endtask

  // Compare each record leaving the merger with the model
  task automatic check_output();
    logic [RECORD_W-1:0] record;
    logic [RECORD_W-1:0] expected;
    time_t ts;
    time_t age;
    int frac;
    int channel;
    int flags;
    if (!(m_axis_tvalid && m_axis_tready)) return;
    if (!first_seen) begin
      if (m_axis_tlast) fail("TLAST on a first beat");
      first_beat = m_axis_tdata;
      first_beat_now = now;
      first_beat_clock = clock_count;
      first_seen = 1'b1;
      if (sent_valid) fail("sent report on a first beat");
      return;
    end
    first_seen = 1'b0;
    if (!m_axis_tlast) fail("TLAST missing on a second beat");
    record = {m_axis_tdata, first_beat};
    ts = bits_ts(record);
    frac = int'(record[REC_FRAC_LSB+:FRAC_W]);
    channel = int'(record[REC_CHANNEL_LSB+:CHANNEL_W]);
    age = now - ts;
    sends++;
    phase_sends++;

    // Check the release age and the order
    if (age < time_t'(L_RELEASE) || age[63]) begin
      fail($sformatf("channel %0d record released at age %0d", channel, age));
    end
    if (last_valid && key_before(ts, frac, channel, last_ts, last_frac, last_channel)) begin
      fail($sformatf(
           "key %0h.%0d ch %0d after %0h.%0d ch %0d",
           ts,
           frac,
           channel,
           last_ts,
           last_frac,
           last_channel
           ));
    end
    check_latency(first_beat_now - ts);
    last_done_clock = clock_count;
    last_valid = 1'b1;
    last_ts = ts;
    last_frac = frac;
    last_channel = channel;
    for (int other = 0; other < NUM_CHANNELS; other++) begin
      if (other != channel && model_count[other] != 0) begin
        expected = model_record[other][model_head[other]];
        if (key_before(
                bits_ts(expected), int'(expected[REC_FRAC_LSB+:FRAC_W]), other, ts, frac, channel
            )) begin
          fail($sformatf(
               "channel %0d sent ahead of a smaller key held on channel %0d", channel, other));
        end
      end
    end

    // Check the record against the queue front
    if (model_count[channel] == 0) begin
      fail($sformatf("channel %0d sent a record it never accepted", channel));
    end else begin
      expected = model_record[channel][model_head[channel]];
      if (record != expected) begin
        fail($sformatf("channel %0d record %h, expected %h", channel, record, expected));
      end
      model_head[channel]  = (model_head[channel] + 1) % MODEL_DEPTH;
      model_count[channel] = model_count[channel] - 1;
    end

    // Check the sent report
    flags = int'(record[REC_FLAGS_LSB+:FLAG_W]);
    if (!sent_valid) fail("sent report missing");
    if (sent_channel != CHANNEL_W'(channel)) fail("sent report channel");
    if (sent_class != slk_class_e'(record[REC_CLASS_LSB+:2])) fail("sent report class");
    if (sent_pileup != (flags[FLAG_PILEUP] || flags[FLAG_SECOND_TRIGGER] || flags[FLAG_RIDING]))
      fail("sent report pile-up");
  endtask

  // Check the release latency of a record that met no competition
  task automatic check_latency(input time_t first_age);
    int held;
    held = 0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) held += model_count[channel];
    if (ready_mode != READY_HIGH || held != 1 || first_beat_clock < last_done_clock + 16) return;
    latency_checked++;
    if (int'(first_age) > latency_worst) latency_worst = int'(first_age);
    if (first_age > RELEASE_TIME + 8) begin
      fail($sformatf("uncontested record left at age %0d", first_age));
    end
  endtask

  // Lone records, each sent before the next arrives
  task automatic isolated(input int count);
    slk_record_t record;
    ready_mode = READY_HIGH;
    for (int index = 0; index < count; index++) begin
      record = make_record(below(NUM_CHANNELS), now + 1 - time_t'(below(L_RELEASE)), below(64));
      drive(1'b1, record);
      idle(L_RELEASE + 40);
    end
  endtask

  // Sixteen channels with one time stamp in consecutive clocks
  task automatic same_stamp(input int rounds, input logic same_frac);
    slk_record_t record;
    time_t ts;
    for (int round = 0; round < rounds; round++) begin
      ts = now + 1;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        record = make_record(channel, ts, same_frac ? 5 : below(64));
        drive(1'b1, record);
      end
      idle(1 + below(8));
    end
  endtask

  // One time stamp on every channel, each record arriving at an empty queue,
  // with fractions in an order unrelated to the channel numbers
  task automatic same_stamp_fractions(input int rounds);
    slk_record_t record;
    time_t ts;
    int offset;
    for (int round = 0; round < rounds; round++) begin
      ts = now + 1;
      offset = below(64);
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        record = make_record(channel, ts, (offset + 37 * (NUM_CHANNELS - 1 - channel)) % 64);
        drive(1'b1, record);
      end
      drain();
    end
  endtask

  // Fill every queue with TREADY low, then time the drain
  task automatic rate();
    slk_record_t record;
    time_t base;
    longint unsigned span;
    int start_sends;
    int measured;
    int round;
    ready_mode = READY_LOW;
    base = now + 1 - time_t'(400);
    for (int index = 0; index < (DEPTH + 2) * NUM_CHANNELS; index++) begin
      round  = index / NUM_CHANNELS;
      record = make_record(index % NUM_CHANNELS, base + SPACING_TIME * time_t'(round), below(64));
      drive(1'b1, record);
    end
    idle(L_RELEASE);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (model_count[channel] < DEPTH) begin
        fail($sformatf("channel %0d holds %0d before the rate test", channel, model_count[channel]
             ));
      end
    end
    ready_mode  = READY_HIGH;
    start_sends = sends;
    while (sends < start_sends + 8) drive(1'b0, '0);
    mark_send_clock = clock_count;
    while (sends < start_sends + 8 + 96) drive(1'b0, '0);
    span = clock_count - mark_send_clock;
    measured = int'(span);
    $display("  rate: 96 records in %0d clocks, %0d.%02d clocks per record", measured,
             measured / 96, (measured % 96) * 100 / 96);
    if (measured > 4 * 96) fail("sustained rate slower than one record every four clocks");
  endtask

  // Move the time base by a large amount in one clock
  task automatic jump(input time_t amount);
    @(negedge clk);
    now = now + amount;
    record_bus.valid = 1'b0;
    m_axis_tready = next_ready();
  endtask

  // Hold records with TREADY low across two jumps of the time base, then
  // check that they all leave back to back once TREADY rises
  task automatic long_stall(input time_t first_jump, input time_t second_jump);
    slk_record_t record;
    time_t base;
    int fill[NUM_CHANNELS];
    int held;
    int start_sends;
    longint unsigned open_clock;
    longint unsigned limit;

    // Queue up to a full queue per channel, ages below the release age
    ready_mode = READY_LOW;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) fill[channel] = 1 + below(DEPTH);
    base = now + 1 - time_t'(400);
    for (int round = 0; round < DEPTH; round++) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (round < fill[channel]) begin
          record = make_record(channel, base + SPACING_TIME * time_t'(round), below(64));
          drive(1'b1, record);
        end else begin
          drive(1'b0, '0);
        end
      end
    end
    idle(L_RELEASE + 20);

    // Jump while the records wait
    jump(first_jump);
    idle(30);
    jump(second_jump);
    idle(30);
    held = 0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) held += model_count[channel];
    $display("  stall: %0d records held, time base now %h", held, now);
    if (held < NUM_CHANNELS) fail($sformatf("only %0d records held in the stall", held));

    // Release them and time the drain
    ready_mode = READY_HIGH;
    start_sends = sends;
    open_clock = clock_count;
    limit = longint'(4 * held + 16);
    while (sends < start_sends + held && clock_count - open_clock <= limit) drive(1'b0, '0);
    if (sends < start_sends + held) begin
      fail($sformatf(
           "%0d of %0d held records left within %0d clocks of TREADY",
           sends - start_sends,
           held,
           limit
           ));
    end else begin
      $display("  stall: %0d records left in %0d clocks", held, clock_count - open_clock);
    end
  endtask

  // Run one phase and report
  task automatic phase_done(input string name);
    drain();
    $display("phase %s: %0d arrivals, %0d drops, %0d sent, %0d errors so far", name, arrivals,
             drops, sends, errors);
    phase_sends = 0;
  endtask

  initial begin
    int seed;
    errors = 0;
    arrivals = 0;
    drops = 0;
    sends = 0;
    phase_sends = 0;
    clock_count = 0;
    last_done_clock = 0;
    latency_checked = 0;
    latency_worst = 0;
    ready_mode = READY_HIGH;
    rst_n = 1'b0;
    now = '0;
    record_bus.valid = 1'b0;
    record_bus.payload = '0;
    m_axis_tready = 1'b1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = 64'h9e37_79b9_7f4a_7c15 ^ 64'(seed);
    void'(draw());
    $display("merger unit test, seed %0d", seed);

    // Single records and release latency
    restart(64'h0000_0000_0001_0000);
    isolated(8);
    traffic(600, 3, READY_HIGH);
    phase_done("sparse");
    $display("  latency: %0d uncontested records, first beat at age %0d at most", latency_checked,
             latency_worst);
    if (latency_checked == 0) fail("no uncontested record to time");

    // Equal stamps across all channels
    restart(64'h0000_1234_0000_0000);
    same_stamp(6, 1'b1);
    same_stamp(6, 1'b0);
    phase_done("same-stamp");

    // Equal stamps, fraction order against channel order, empty queues
    restart(64'h0000_4321_0000_0000);
    same_stamp_fractions(4);
    phase_done("same-stamp-fractions");

`ifndef SLK_DIRECTED_ONLY
    // Time base wraps through zero
    restart(64'hffff_ffff_ffff_ffff - 64'd1000);
    traffic(3000, 40, READY_RANDOM);
    phase_done("wrap");

    // Random arrivals against each TREADY profile
    restart(draw());
    traffic(4000, 30, READY_HIGH);
    phase_done("ready-high");
    restart(draw());
    traffic(4000, 60, READY_RANDOM);
    phase_done("ready-random");
    restart(draw());
    traffic(6000, 90, READY_STALLS);
    phase_done("ready-stalls");

    // Long stall with full queues and drops
    restart(draw());
    traffic(3000, 95, READY_LOW);
    traffic(2000, 95, READY_RANDOM);
    phase_done("full-queues");
`endif

    // Records held through jumps of more than 2^47 and 2^48 clocks
    restart(draw());
    long_stall(64'h0000_8000_0000_0000 + (draw() & 64'hffff_ffff),
               64'h0001_0000_0000_0000 + (draw() & 64'hffff_ffff));
    phase_done("long-stall");

    // Records held while the time base wraps, then through the jumps
    restart(64'hffff_ffff_ffff_ffff - 64'd200);
    long_stall(64'h0000_8000_0000_0123, 64'h0001_0000_0000_0456);
    phase_done("stall-wrap");

    // Sustained rate
    restart(64'hffff_ffff_ffff_ffff - 64'd300);
    rate();
    phase_done("rate");

    if (drops == 0) fail("no record was dropped");
    verdict_given = 1'b1;
    if (errors == 0 && sends + drops == arrivals) begin
      $display("PASS: merger, %0d arrivals, %0d drops, %0d sent", arrivals, drops, sends);
      $finish;
    end else begin
      $display("FAIL: merger, %0d errors, %0d arrivals, %0d drops, %0d sent", errors, arrivals,
               drops, sends);
      $fatal(1, "merger unit test failed");
    end
  end

  // Report a run that the simulator ended at its own error limit
  final begin
    if (!verdict_given) $display("FAIL: merger, ended by the simulator before the verdict");
  end

endmodule
