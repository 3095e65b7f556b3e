// Event processor checker

module slk_event_processor_checker
  import slk_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = NUM_CHANNELS_MAX,
    parameter int unsigned LATENCY = 7
) (
    input logic                                clk,
    input logic                                rst_n,
    input slk_time_t                           now,
          slk_event_if.sink                    events       [NUM_CHANNELS],
    input logic             [NUM_CHANNELS-1:0] request,
    input logic             [NUM_CHANNELS-1:0] grant,
    input logic                                granted,
    input logic             [   CHANNEL_W-1:0] grant_index,
    input slk_event_t                          chosen,
    input logic                                record_valid,
    input slk_record_t                         record,
    input logic                                busy,
    input logic                                rebuild_valid,
    input slk_tick_t                           rebuild_age
);

  localparam int unsigned WAIT_W = $clog2(NUM_CHANNELS + 1);
  localparam int unsigned CHECK_W = 64;
  localparam int unsigned RATIO_ONE_LOG2 = 16;
  localparam int unsigned TOLERANCE_LOG2 = 6;

  // Grants
  logic [NUM_CHANNELS-1:0] ready;

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_ready
    assign ready[channel] = events[channel].ready;
  end

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled, and an attempt that
  // looks back needs the clocks it reads out of reset.

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> ready == grant)
  else $error("event processor: ready %b differs from grant %b", ready, grant);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> $onehot0(grant))
  else $error("event processor: grants %b in one clock", grant);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> (grant & ~request) == '0)
  else $error("event processor: grant %b without a request %b", grant, request);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> granted == (request != '0))
  else $error("event processor: requests %b left without a grant", request);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && granted |-> grant[grant_index] && int'(grant_index) < NUM_CHANNELS)
  else $error("event processor: grant index %0d does not match grant %b", grant_index, grant);

  // Count the clocks each channel waits
  logic [NUM_CHANNELS-1:0][WAIT_W-1:0] waited_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited_q <= '0;
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (request[channel] && !grant[channel]) begin
          waited_q[channel] <= waited_q[channel] + 1'b1;
        end else begin
          waited_q[channel] <= '0;
        end
      end
    end
  end

  logic [NUM_CHANNELS-1:0] overdue;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      overdue[channel] = int'(waited_q[channel]) >= NUM_CHANNELS;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> (request & overdue) == '0)
  else
    $error(
        "event processor: channels %b waited %0d clocks or more", request & overdue, NUM_CHANNELS
    );

  // Count clocks since reset, the sample tick of the channels
  slk_tick_t tick_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_q <= '0;
    end else begin
      tick_q <= tick_q + TICK_W'(1);
    end
  end

  // Expect the time of the event's sample: now less its age in the grant clock
  slk_tick_t grant_age;
  slk_time_t expected_ts;

  assign grant_age   = tick_q - chosen.stamp.tick;
  assign expected_ts = now - TIME_W'(grant_age);

  // Follow each accepted event to its record
  logic       [LATENCY-1:0]                accepted_q;
  logic       [LATENCY-1:0][CHANNEL_W-1:0] channel_q;
  slk_event_t [LATENCY-1:0]                event_q;
  slk_time_t  [LATENCY-1:0]                expected_ts_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_q <= '0;
    end else begin
      accepted_q <= {accepted_q[LATENCY-2:0], granted};
    end
    channel_q <= {channel_q[LATENCY-2:0], grant_index};
    event_q <= {event_q[LATENCY-2:0], chosen};
    expected_ts_q <= {expected_ts_q[LATENCY-2:0], expected_ts};
  end

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> record_valid == accepted_q[LATENCY-1])
  else
    $error(
        "event processor: record valid %b, event accepted %0d clocks ago %b",
        record_valid,
        LATENCY,
        accepted_q[LATENCY-1]
    );

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && record_valid |-> !$isunknown(
      record
  ))
  else $error("event processor: record with unknown fields");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && record_valid |-> record.channel == channel_q[LATENCY-1]
          && record.stamp.frac == event_q[LATENCY-1].stamp.frac
          && record.short_sum == event_q[LATENCY-1].short_sum
          && record.tail_sum == event_q[LATENCY-1].tail_sum
          && record.total_sum == event_q[LATENCY-1].total_sum)
  else
    $error(
        "event processor: record of channel %0d does not match the event accepted", record.channel
    );

  // Check the rebuilt time stamp
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && record_valid |-> record.stamp.ts == expected_ts_q[LATENCY-1])
  else
    $error(
        "event processor: time stamp %0h of channel %0d, expected %0h",
        record.stamp.ts,
        record.channel,
        expected_ts_q[LATENCY-1]
    );

  // An age of 2^16 clocks would alias to a young event. Every record reaches the merger below
  // L_REL, so an age at or above it means the channels have changed.
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && rebuild_valid |-> rebuild_age < TICK_W'(L_REL))
  else $error("event processor: event %0d clocks old at the time-stamp rebuild", rebuild_age);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && record_valid |-> (record.flags | FLAG_W'(1 << FLAG_RATIO_INVALID))
          == (event_q[LATENCY-1].flags | FLAG_W'(1 << FLAG_RATIO_INVALID)))
  else
    $error(
        "event processor: flags %h of channel %0d differ from the event's %h",
        record.flags,
        record.channel,
        event_q[LATENCY-1].flags
    );

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (accepted_q != '0) |-> busy)
  else $error("event processor: not busy with events inside");

  // Ratio against tail / total, within the midpoint error of the reciprocal
  logic signed [CHECK_W-1:0] tail;
  logic signed [CHECK_W-1:0] total;
  logic signed [CHECK_W-1:0] scaled_ratio;
  logic signed [CHECK_W-1:0] scaled_tail;
  logic signed [CHECK_W-1:0] tolerance;
  logic                      ratio_defined;

  always_comb begin
    tail = CHECK_W'(record.tail_sum);
    total = CHECK_W'(record.total_sum);
    scaled_ratio = $signed({1'b0, record.ratio}) * total;
    scaled_tail = tail <<< RATIO_ONE_LOG2;
    tolerance = (tail <<< TOLERANCE_LOG2) + 2 * total;
    ratio_defined = total > 0 && tail >= 0 && tail < total;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && record_valid && (total <= 0 || tail < 0)
          |-> record.ratio == '0 && record.flags[FLAG_RATIO_INVALID]
          && record.class_code == CLASS_INVALID)
  else $error("event processor: undefined ratio not reported as invalid");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && record_valid && total > 0 && tail >= total |-> record.ratio == '1)
  else $error("event processor: tail at or above total gave ratio %h", record.ratio);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && record_valid && ratio_defined |-> scaled_ratio <= scaled_tail + tolerance
          && (record.ratio == '1 || scaled_ratio >= scaled_tail - tolerance))
  else
    $error(
        "event processor: ratio %h far from tail %0d / total %0d",
        record.ratio,
        record.tail_sum,
        record.total_sum
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && record_valid && (total <= 0) |-> record.bin == '0)
  else $error("event processor: bin %0d for a total at or below zero", record.bin);

endmodule

bind slk_event_processor slk_event_processor_checker #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .LATENCY(LATENCY)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .now(now),
    .events(events),
    .request(request),
    .grant(grant),
    .granted(granted),
    .grant_index(grant_index),
    .chosen(chosen),
    .record_valid(records.valid),
    .record(records.payload),
    .busy(busy),
    .rebuild_valid(valid_q[AGE_STAGE+1]),
    .rebuild_age(age_q)
);
