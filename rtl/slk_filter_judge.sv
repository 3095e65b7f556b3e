// Cross-talk and veto judge

module slk_filter_judge
  import slk_filter_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
          slk_filter_config_if.judge  settings,
          slk_filter_record_if.sink   records,
          slk_filter_verdict_if.judge verdicts,
          slk_filter_count_if.judge   count,
          slk_filter_status_if.judge  status
);

  // Sixteen channel deadlines, then the veto deadline
  localparam int unsigned DEADLINES = FILTER_CHANNELS + 1;
  localparam int unsigned VETO_SLOT = FILTER_CHANNELS;
  localparam int unsigned LOW_SUM_W = KEY_LOW_W + 1;

  typedef logic [KEY_LOW_W-1:0] key_low_t;
  typedef logic [KEY_HIGH_W-1:0] key_high_t;
  typedef logic [DEADLINE_HIGH_W-1:0] deadline_high_t;
  typedef logic [LOW_SUM_W-1:0] low_sum_t;

  // Rule state
  key_low_t        [       DEADLINES-1:0] deadline_low_q;
  deadline_high_t  [       DEADLINES-1:0] deadline_high_q;
  logic            [       DEADLINES-1:0] deadline_open_q;
  slk_filter_key_t                        previous_key_q;

  // Arrival clock + 1: record tests, low sums, order compare
  key_low_t                               record_low;
  key_high_t                              record_high;
  logic                                   record_veto;
  logic                                   record_veto_open;
  logic                                   record_source;
  logic                                   record_target;

  // Arrival clock + 2: order error, high sums, deadline compares
  logic                                   split_valid_q;
  logic                                   split_enabled_q;
  logic                                   split_fresh_q;
  key_low_t                               split_key_low_q;
  key_high_t                              split_key_high_q;
  logic            [FILTER_CHANNEL_W-1:0] split_channel_q;
  logic                                   split_veto_q;
  logic                                   split_veto_open_q;
  logic                                   split_source_q;
  logic                                   split_target_q;
  logic            [ FILTER_CHANNELS-1:0] split_neighbors_q;
  low_sum_t                               split_crosstalk_low_q;
  low_sum_t                               split_veto_low_q;
  logic                                   split_below_high_q;
  logic                                   split_equal_high_q;
  logic                                   split_below_low_q;
  logic            [ FILTER_RECORD_W-1:0] split_record_q;
  logic                                   split_order_error;
  deadline_high_t                         split_crosstalk_high;
  deadline_high_t                         split_veto_high;
  deadline_high_t                         split_key_high_wide;

  // Arrival clock + 3: hits, verdict, state update
  logic                                   match_valid_q;
  logic                                   match_enabled_q;
  logic                                   match_clear_q;
  logic                                   match_order_error_q;
  logic            [FILTER_CHANNEL_W-1:0] match_channel_q;
  logic                                   match_veto_q;
  logic                                   match_veto_open_q;
  logic                                   match_source_q;
  logic                                   match_target_q;
  logic            [ FILTER_CHANNELS-1:0] match_neighbors_q;
  key_low_t                               match_crosstalk_low_q;
  deadline_high_t                         match_crosstalk_high_q;
  key_low_t                               match_veto_low_q;
  deadline_high_t                         match_veto_high_q;
  logic            [       DEADLINES-1:0] match_high_below_q;
  logic            [       DEADLINES-1:0] match_high_equal_q;
  logic            [       DEADLINES-1:0] match_low_within_q;
  logic            [ FILTER_RECORD_W-1:0] match_record_q;
  logic            [       DEADLINES-1:0] reached;
  logic            [       DEADLINES-1:0] opened;
  logic                                   crosstalk;
  logic                                   vetoed;
  logic                                   crosstalk_holds;
  logic                                   veto_holds;
  logic                                   drop;

  // Arrival clock + 4: verdict and strobes
  logic                                   verdict_valid_q;
  logic                                   verdict_enabled_q;
  logic                                   verdict_drop_q;
  logic                                   verdict_tag_crosstalk_q;
  logic                                   verdict_tag_vetoed_q;
  logic                                   verdict_crosstalk_q;
  logic                                   verdict_vetoed_q;
  logic                                   verdict_order_error_q;
  logic            [FILTER_CHANNEL_W-1:0] verdict_channel_q;
  logic            [ FILTER_RECORD_W-1:0] verdict_record_q;

  // Test the record against the settings
  always_comb begin
    record_low = records.fields.key[KEY_LOW_W-1:0];
    record_high = records.fields.key[KEY_W-1:KEY_LOW_W];
    record_veto = settings.rules.veto_channels[records.fields.channel];
    record_veto_open = record_veto
        && (records.fields.flags & settings.rules.veto_flag_reject) == '0;
    record_source = !record_veto && settings.rules.xt_source_class[records.fields.class_code]
        && (records.fields.flags & settings.rules.source_flag_reject) == '0;
    record_target = !record_veto && settings.rules.xt_target_class[records.fields.class_code];
  end

  // Split the sums and the order compare into halves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      split_valid_q   <= 1'b0;
      split_enabled_q <= 1'b0;
    end else begin
      split_valid_q   <= records.valid;
      split_enabled_q <= records.valid && records.enable;
    end
  end

  always_ff @(posedge clk) begin
    split_fresh_q <= records.fresh;
    split_key_low_q <= record_low;
    split_key_high_q <= record_high;
    split_channel_q <= records.fields.channel;
    split_veto_q <= record_veto;
    split_veto_open_q <= record_veto_open;
    split_source_q <= record_source;
    split_target_q <= record_target;
    split_neighbors_q <= settings.neighbors[records.fields.channel];
    split_crosstalk_low_q <= low_sum_t'(record_low) + low_sum_t'(settings.rules.xt_window);
    split_veto_low_q <= low_sum_t'(record_low) + low_sum_t'(settings.rules.veto_window);
    split_below_high_q <= (record_high < previous_key_q[KEY_W-1:KEY_LOW_W]);
    split_equal_high_q <= (record_high == previous_key_q[KEY_W-1:KEY_LOW_W]);
    split_below_low_q <= (record_low < previous_key_q[KEY_LOW_W-1:0]);
    split_record_q <= records.record;
  end

  // Replace the previous key
  // It needs no reset, because the first enabled record after a reset comes fresh and
  // ignores it.
  always_ff @(posedge clk) begin
    if (records.valid && records.enable) begin
      previous_key_q <= records.fields.key;
    end
  end

  // Finish the order check and the high halves
  always_comb begin
    split_order_error = split_enabled_q && !split_fresh_q
        && (split_below_high_q || split_equal_high_q && split_below_low_q);
    split_key_high_wide = deadline_high_t'(split_key_high_q);
    split_crosstalk_high = split_key_high_wide + deadline_high_t'(split_crosstalk_low_q[KEY_LOW_W]);
    split_veto_high = split_key_high_wide + deadline_high_t'(split_veto_low_q[KEY_LOW_W]);
  end

  // Compare the key halves with every deadline
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < DEADLINES; slot++) begin
      match_high_below_q[slot] <= (split_key_high_wide < deadline_high_q[slot]);
      match_high_equal_q[slot] <= (split_key_high_wide == deadline_high_q[slot]);
      match_low_within_q[slot] <= (split_key_low_q <= deadline_low_q[slot]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      match_valid_q   <= 1'b0;
      match_enabled_q <= 1'b0;
    end else begin
      match_valid_q   <= split_valid_q;
      match_enabled_q <= split_enabled_q;
    end
  end

  always_ff @(posedge clk) begin
    match_clear_q <= split_fresh_q || split_order_error;
    match_order_error_q <= split_order_error;
    match_channel_q <= split_channel_q;
    match_veto_q <= split_veto_q;
    match_veto_open_q <= split_veto_open_q;
    match_source_q <= split_source_q;
    match_target_q <= split_target_q;
    match_neighbors_q <= split_neighbors_q;
    match_crosstalk_low_q <= split_crosstalk_low_q[KEY_LOW_W-1:0];
    match_crosstalk_high_q <= split_crosstalk_high;
    match_veto_low_q <= split_veto_low_q[KEY_LOW_W-1:0];
    match_veto_high_q <= split_veto_high;
    match_record_q <= split_record_q;
  end

  // Judge against the deadlines that earlier records left
  always_comb begin
    reached = deadline_open_q & (match_high_below_q | match_high_equal_q & match_low_within_q);
    crosstalk = match_enabled_q && match_target_q && !match_clear_q
        && (match_neighbors_q & reached[FILTER_CHANNELS-1:0]) != '0;
    vetoed = match_enabled_q && !match_veto_q && !match_clear_q && reached[VETO_SLOT];
    crosstalk_holds = crosstalk && settings.rules.xt_action != ACTION_OFF;
    veto_holds = vetoed && settings.rules.veto_action != ACTION_OFF;
    drop = crosstalk_holds && settings.rules.xt_action == ACTION_DROP
        || veto_holds && settings.rules.veto_action == ACTION_DROP;
  end

  // Open the record's own deadline, whatever its verdict
  always_comb begin
    for (int unsigned slot = 0; slot < FILTER_CHANNELS; slot++) begin
      opened[slot] = match_enabled_q && match_source_q
          && match_channel_q == FILTER_CHANNEL_W'(slot);
    end
    opened[VETO_SLOT] = match_enabled_q && match_veto_open_q;
  end

  // Close every deadline on a clear, then apply the update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deadline_open_q <= '0;
    end else if (match_enabled_q) begin
      deadline_open_q <= (match_clear_q ? '0 : deadline_open_q) | opened;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < FILTER_CHANNELS; slot++) begin
      if (opened[slot]) begin
        deadline_low_q[slot]  <= match_crosstalk_low_q;
        deadline_high_q[slot] <= match_crosstalk_high_q;
      end
    end
    if (opened[VETO_SLOT]) begin
      deadline_low_q[VETO_SLOT]  <= match_veto_low_q;
      deadline_high_q[VETO_SLOT] <= match_veto_high_q;
    end
  end

  // Register the verdict and the strobes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_valid_q <= 1'b0;
      verdict_enabled_q <= 1'b0;
      verdict_drop_q <= 1'b0;
      verdict_tag_crosstalk_q <= 1'b0;
      verdict_tag_vetoed_q <= 1'b0;
      verdict_crosstalk_q <= 1'b0;
      verdict_vetoed_q <= 1'b0;
      verdict_order_error_q <= 1'b0;
    end else begin
      verdict_valid_q <= match_valid_q;
      verdict_enabled_q <= match_enabled_q;
      verdict_drop_q <= drop;
      verdict_tag_crosstalk_q <= crosstalk_holds && !drop;
      verdict_tag_vetoed_q <= veto_holds && !drop;
      verdict_crosstalk_q <= crosstalk_holds;
      verdict_vetoed_q <= veto_holds;
      verdict_order_error_q <= match_enabled_q && match_order_error_q;
    end
  end

  always_ff @(posedge clk) begin
    verdict_channel_q <= match_channel_q;
    verdict_record_q  <= match_record_q;
  end

  assign verdicts.valid = verdict_valid_q;
  assign verdicts.record = verdict_record_q;
  assign verdicts.drop = verdict_drop_q;
  assign verdicts.tag_crosstalk = verdict_tag_crosstalk_q;
  assign verdicts.tag_vetoed = verdict_tag_vetoed_q;

  assign count.dropped = verdict_drop_q;
  assign count.crosstalk = verdict_crosstalk_q;
  assign count.vetoed = verdict_vetoed_q;
  assign count.order_error = verdict_order_error_q;
  assign count.channel = verdict_channel_q;

  // Occupancy, arrival clock + 1 to + 4
  assign status.busy = records.valid && records.enable || split_enabled_q || match_enabled_q
      || verdict_enabled_q;
  assign status.judge_empty = !(records.valid || split_valid_q || match_valid_q || verdict_valid_q);

endmodule
