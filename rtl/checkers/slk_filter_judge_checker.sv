// Filter judge checker

module slk_filter_judge_checker
  import slk_filter_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input slk_filter_settings_t settings,
    input logic [FILTER_CHANNELS-1:0] neighbors[FILTER_CHANNELS],
    input logic record_valid,
    input logic [FILTER_RECORD_W-1:0] record,
    input slk_filter_fields_t fields,
    input logic record_enable,
    input logic record_fresh,
    input logic verdict_valid,
    input logic [FILTER_RECORD_W-1:0] verdict_record,
    input logic drop,
    input logic tag_crosstalk,
    input logic tag_vetoed,
    input logic dropped,
    input logic crosstalk,
    input logic vetoed,
    input logic order_error,
    input logic [FILTER_CHANNEL_W-1:0] channel,
    input logic busy,
    input logic judge_empty,
    input logic [FILTER_CHANNELS:0][KEY_LOW_W-1:0] deadline_low,
    input logic [FILTER_CHANNELS:0][DEADLINE_HIGH_W-1:0] deadline_high,
    input logic [FILTER_CHANNELS:0] deadline_open
);

  localparam int unsigned DEADLINES = FILTER_CHANNELS + 1;
  localparam int unsigned VETO_SLOT = FILTER_CHANNELS;

  // Clocks from a record on the record port to its verdict
  localparam int unsigned FLIGHT = L_JUDGE - 1;
  localparam int unsigned LAST = FLIGHT - 1;

  // Window ends are found a clock after the record port, once the deadlines hold every
  // earlier update
  localparam int unsigned END_LAST = LAST - 1;

  // Rules applied to the record on the record port
  logic record_veto;
  logic record_veto_open;
  logic record_source;
  logic record_target;
  logic record_order_error;
  slk_filter_fields_t record_fields;
  logic window_end;
  logic veto_end;
  slk_filter_key_t previous_key_q;
  logic seen_enabled_q;

  // Records in flight, by clocks since the record port
  logic [FLIGHT-1:0] valid_delay_q;
  logic [FLIGHT-1:0] enabled_delay_q;
  logic [FLIGHT-1:0] fresh_delay_q;
  logic [FLIGHT-1:0] veto_delay_q;
  logic [FLIGHT-1:0] veto_open_delay_q;
  logic [FLIGHT-1:0] source_delay_q;
  logic [FLIGHT-1:0] target_delay_q;
  logic [FLIGHT-1:0] order_error_delay_q;
  logic [END_LAST:0] window_end_delay_q;
  logic [END_LAST:0] veto_end_delay_q;
  slk_filter_fields_t [FLIGHT-1:0] fields_delay_q;
  logic [FLIGHT-1:0][FILTER_RECORD_W-1:0] record_delay_q;

  // Deadlines as they stand and as they stood a clock before
  slk_filter_deadline_t [DEADLINES-1:0] deadline;
  slk_filter_deadline_t [DEADLINES-1:0] deadline_before_q;
  logic [DEADLINES-1:0] open_before_q;
  slk_filter_key_t [DEADLINES-1:0] set_key_q;
  slk_filter_key_t [DEADLINES-1:0] set_key;
  logic [DEADLINES-1:0] owner;
  logic [DEADLINES-1:0] changed;
  slk_filter_deadline_t [DEADLINES-1:0] expected;
  slk_filter_key_t verdict_key;
  logic verdict_clear;
  slk_filter_settings_t settings_before_q;
  logic [FILTER_CHANNELS-1:0] neighbors_before_q[FILTER_CHANNELS];

  // Apply the rules to the arriving record
  always_comb begin
    record_veto = settings.veto_channels[fields.channel];
    record_veto_open = record_veto && (fields.flags & settings.veto_flag_reject) == '0;
    record_source = !record_veto && settings.xt_source_class[fields.class_code]
        && (fields.flags & settings.source_flag_reject) == '0;
    record_target = !record_veto && settings.xt_target_class[fields.class_code];
    record_order_error = record_enable && !record_fresh && fields.key < previous_key_q;
    record_fields = slk_filter_fields(record);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_enabled_q <= 1'b0;
    end else if (record_valid && record_enable) begin
      seen_enabled_q <= 1'b1;
    end
    if (record_valid && record_enable) begin
      previous_key_q <= fields.key;
    end
  end

  // Find a key that lands exactly on the end of an open window
  always_comb begin
    window_end = 1'b0;
    for (int unsigned slot = 0; slot < FILTER_CHANNELS; slot++) begin
      window_end |= neighbors[fields_delay_q[0].channel][slot] && deadline_open[slot]
          && deadline[slot] == slk_filter_deadline_t'(fields_delay_q[0].key);
    end
    veto_end = deadline_open[VETO_SLOT]
        && deadline[VETO_SLOT] == slk_filter_deadline_t'(fields_delay_q[0].key);
  end

  // Delay the records to their verdicts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_delay_q   <= '0;
      enabled_delay_q <= '0;
    end else begin
      valid_delay_q   <= {valid_delay_q[FLIGHT-2:0], record_valid};
      enabled_delay_q <= {enabled_delay_q[FLIGHT-2:0], record_valid && record_enable};
    end
  end

  always_ff @(posedge clk) begin
    fresh_delay_q <= {fresh_delay_q[FLIGHT-2:0], record_fresh};
    veto_delay_q <= {veto_delay_q[FLIGHT-2:0], record_veto};
    veto_open_delay_q <= {veto_open_delay_q[FLIGHT-2:0], record_veto_open};
    source_delay_q <= {source_delay_q[FLIGHT-2:0], record_source};
    target_delay_q <= {target_delay_q[FLIGHT-2:0], record_target};
    order_error_delay_q <= {order_error_delay_q[FLIGHT-2:0], record_order_error};
    window_end_delay_q <= {window_end_delay_q[END_LAST-1:0], window_end};
    veto_end_delay_q <= {veto_end_delay_q[END_LAST-1:0], veto_end};
    fields_delay_q <= {fields_delay_q[FLIGHT-2:0], fields};
    record_delay_q <= {record_delay_q[FLIGHT-2:0], record};
  end

  // Follow the deadlines and the keys that set them
  always_comb begin
    verdict_key   = fields_delay_q[LAST].key;
    verdict_clear = fresh_delay_q[LAST] || order_error_delay_q[LAST];
    for (int unsigned slot = 0; slot < DEADLINES; slot++) begin
      deadline[slot] = {deadline_high[slot], deadline_low[slot]};
      changed[slot] = deadline_open[slot]
          && (!open_before_q[slot] || deadline[slot] != deadline_before_q[slot]);
    end
    for (int unsigned slot = 0; slot < FILTER_CHANNELS; slot++) begin
      owner[slot] = enabled_delay_q[LAST] && source_delay_q[LAST]
          && fields_delay_q[LAST].channel == FILTER_CHANNEL_W'(slot);
    end
    owner[VETO_SLOT] = enabled_delay_q[LAST] && veto_open_delay_q[LAST];
    for (int unsigned slot = 0; slot < DEADLINES; slot++) begin
      set_key[slot] = owner[slot] ? verdict_key : set_key_q[slot];
      expected[slot] = slk_filter_deadline_t'(verdict_key) + (slot == VETO_SLOT
          ? slk_filter_deadline_t'(settings.veto_window) : slk_filter_deadline_t'(settings.xt_window));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_before_q <= '0;
    end else begin
      open_before_q <= deadline_open;
    end
    deadline_before_q  <= deadline;
    settings_before_q  <= settings;
    neighbors_before_q <= neighbors;
    for (int unsigned slot = 0; slot < DEADLINES; slot++) begin
      if (owner[slot]) set_key_q[slot] <= verdict_key;
    end
  end

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled.

  // Records from the input
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && record_valid |=> !record_valid)
  else $error("judge: records in consecutive clocks");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && record_valid && record_fresh |-> record_enable)
  else $error("judge: fresh record that is not enabled");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && record_valid && record_enable && !seen_enabled_q |-> record_fresh)
  else $error("judge: first enabled record after reset is not fresh");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && record_valid |-> fields == record_fields)
  else $error("judge: record fields do not match the record");

  // Verdict timing and order
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> verdict_valid == valid_delay_q[LAST])
  else
    $error("judge: verdict valid %0d, expected %0d", $sampled(verdict_valid),
           $sampled(valid_delay_q[LAST]));

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && verdict_valid |-> verdict_record == record_delay_q[LAST])
  else $error("judge: verdict carries another record than the one of L_JUDGE clocks back");

  // Disabled records and strobes
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && verdict_valid && !enabled_delay_q[LAST]
      |-> !drop && !tag_crosstalk && !tag_vetoed && !crosstalk && !vetoed && !order_error)
  else $error("judge: disabled record with a verdict or a strobe");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (dropped || crosstalk || vetoed || order_error)
      |-> verdict_valid && enabled_delay_q[LAST])
  else $error("judge: strobe without the verdict of an enabled record");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (drop || tag_crosstalk || tag_vetoed) |-> verdict_valid)
  else $error("judge: drop or tag without a verdict");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> dropped == drop)
  else $error("judge: DROPPED strobe %0d for drop %0d", $sampled(dropped), $sampled(drop));

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (dropped || crosstalk || vetoed || order_error)
      |-> channel == fields_delay_q[LAST].channel)
  else
    $error("judge: strobe channel %0d, record channel %0d", $sampled(channel),
           $sampled(fields_delay_q[LAST].channel));

  // Actions
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && drop |-> crosstalk && settings.xt_action == ACTION_DROP
      || vetoed && settings.veto_action == ACTION_DROP)
  else $error("judge: drop where no rule set to drop holds");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && crosstalk |-> settings.xt_action != ACTION_OFF && target_delay_q[LAST])
  else $error("judge: cross-talk strobe with the rule off or for a record that is no target");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && vetoed |-> settings.veto_action != ACTION_OFF && !veto_delay_q[LAST])
  else $error("judge: veto strobe with the rule off or for a veto channel record");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && verdict_valid |-> tag_crosstalk == (crosstalk && !drop))
  else
    $error("judge: CROSSTALK tag %0d, expected %0d", $sampled(tag_crosstalk),
           $sampled(crosstalk && !drop));

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && verdict_valid |-> tag_vetoed == (vetoed && !drop))
  else
    $error("judge: VETOED tag %0d, expected %0d", $sampled(tag_vetoed), $sampled(vetoed && !drop));

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && tag_crosstalk |-> settings.xt_action == ACTION_TAG)
  else $error("judge: CROSSTALK tag with XT_ACTION not at tag");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && tag_vetoed |-> settings.veto_action == ACTION_TAG)
  else $error("judge: VETOED tag with VETO_ACTION not at tag");

  // Order and clears
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && verdict_valid |-> order_error == order_error_delay_q[LAST])
  else
    $error("judge: order error %0d, expected %0d", $sampled(order_error),
           $sampled(order_error_delay_q[LAST]));

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && order_error |-> !crosstalk && !vetoed)
  else $error("judge: order error with a hit");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && verdict_valid && verdict_clear |-> !crosstalk && !vetoed)
  else $error("judge: fresh record or order error with a hit");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && verdict_valid && enabled_delay_q[LAST] && verdict_clear
      |-> (deadline_open & ~owner) == '0)
  else $error("judge: deadlines %h still open after a clear", $sampled(deadline_open & ~owner));

  // Deadlines
  for (genvar slot = 0; slot < DEADLINES; slot++) begin : g_deadline
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && owner[slot] |-> deadline_open[slot] && deadline[slot] == expected[slot])
    else $error("judge: deadline %0d not set to the key and window of its record", slot);

    assert property (@(posedge clk) disable iff (!rst_n) rst_n && changed[slot] |-> owner[slot])
    else $error("judge: deadline %0d changed without a record that sets it", slot);

    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && open_before_q[slot] && !deadline_open[slot]
        |-> enabled_delay_q[LAST] && verdict_clear)
    else $error("judge: deadline %0d closed without a fresh record or an order error", slot);

    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && deadline_open[slot] |-> deadline[slot] >= slk_filter_deadline_t'(set_key[slot]))
    else $error("judge: deadline %0d below the key that set it", slot);
  end

  // Occupancy
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> busy == (record_valid && record_enable || enabled_delay_q != '0))
  else $error("judge: busy %0d does not match the enabled records in the judge", $sampled(busy));

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> judge_empty == !(record_valid || valid_delay_q != '0))
  else
    $error("judge: judge_empty %0d does not match the records in the judge", $sampled(judge_empty));

  // Settings held while an enabled record is judged
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && enabled_delay_q != '0 |-> settings == settings_before_q)
  else $error("judge: settings changed under an enabled record");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && busy |-> settings.xt_action != slk_filter_action_e'(2'd3)
      && settings.veto_action != slk_filter_action_e'(2'd3))
  else $error("judge: action 3 under an enabled record");

  for (genvar index = 0; index < FILTER_CHANNELS; index++) begin : g_neighbors
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && enabled_delay_q != '0 |-> neighbors[index] == neighbors_before_q[index])
    else $error("judge: NEIGHBORS of channel %0d changed under an enabled record", index);

    assert property (@(posedge clk) disable iff (!rst_n) rst_n && busy |-> !$isunknown(
        neighbors[index]
    ))
    else $error("judge: unknown NEIGHBORS of channel %0d under an enabled record", index);
  end

  // Unknown values
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !$isunknown(
      {
        record_valid,
        verdict_valid,
        drop,
        tag_crosstalk,
        tag_vetoed,
        dropped,
        crosstalk,
        vetoed,
        order_error,
        busy,
        judge_empty,
        deadline_open
      }
  ))
  else $error("judge: unknown valid, verdict, strobe, status or open bit");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && record_valid |-> !$isunknown(
      {record, fields, record_enable, record_fresh}
  ))
  else $error("judge: unknown value in a record");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && verdict_valid |-> !$isunknown(
      verdict_record
  ))
  else $error("judge: unknown value in a verdict's record");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (dropped || crosstalk || vetoed || order_error) |-> !$isunknown(
      channel
  ))
  else $error("judge: unknown strobe channel");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && busy |-> !$isunknown(settings))
  else $error("judge: unknown settings under an enabled record");

  for (genvar slot = 0; slot < DEADLINES; slot++) begin : g_known
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && deadline_open[slot] |-> !$isunknown(
        deadline[slot]
    ))
    else $error("judge: unknown value in open deadline %0d", slot);
  end

  // Cover points
  cover_window_end_crosstalk :
  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && crosstalk && window_end_delay_q[END_LAST]);
  cover_window_end_veto :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && vetoed && veto_end_delay_q[END_LAST]);
  cover_both_rules :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && crosstalk && vetoed);
  cover_order_error_source :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && order_error && source_delay_q[LAST]);
  cover_order_error_plain :
  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && order_error && !source_delay_q[LAST] && !veto_open_delay_q[LAST]);
  cover_fresh_closes :
  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && enabled_delay_q[LAST] && fresh_delay_q[LAST] && open_before_q != '0);
  cover_drop :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && drop);
  cover_records_two_apart :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && record_valid ##2 record_valid);

endmodule

bind slk_filter_judge slk_filter_judge_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .settings(settings.rules),
    .neighbors(settings.neighbors),
    .record_valid(records.valid),
    .record(records.record),
    .fields(records.fields),
    .record_enable(records.enable),
    .record_fresh(records.fresh),
    .verdict_valid(verdicts.valid),
    .verdict_record(verdicts.record),
    .drop(verdicts.drop),
    .tag_crosstalk(verdicts.tag_crosstalk),
    .tag_vetoed(verdicts.tag_vetoed),
    .dropped(count.dropped),
    .crosstalk(count.crosstalk),
    .vetoed(count.vetoed),
    .order_error(count.order_error),
    .channel(count.channel),
    .busy(status.busy),
    .judge_empty(status.judge_empty),
    .deadline_low(deadline_low_q),
    .deadline_high(deadline_high_q),
    .deadline_open(deadline_open_q)
);
