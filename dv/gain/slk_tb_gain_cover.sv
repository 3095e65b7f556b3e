// Gain engine cover points

module slk_tb_gain_cover
  import slk_pkg::BEAT_W;
  import slk_gain_pkg::*;
(
    input logic                                                                    clk,
    input logic                                                                    rst_n,
    input logic                                                                    s_axis_tvalid,
    input logic                                                                    s_axis_tready,
    input logic                  [              BEAT_W-1:0]                        s_axis_tdata,
    input logic                                                                    s_axis_tlast,
    input logic                                                                    psel,
    input logic                                                                    penable,
    input logic                                                                    pwrite,
    input logic                  [                    15:0]                        paddr,
    input logic                  [                    31:0]                        pwdata,
    input logic                  [                     3:0]                        pstrb,
    input logic                                                                    pready,
    input logic                                                                    pslverr,
    input logic                  [       GAIN_CHANNELS-1:0]                        gain_strobe,
    input logic                                                                    enable,
    input logic                  [       GAIN_CHANNELS-1:0]                        tracking,
    input slk_gain_global_t                                                        global_settings,
    input slk_gain_channel_t     [       GAIN_CHANNELS-1:0]                        channel_settings,
    input logic                                                                    code_write,
    input logic                  [      GAIN_CHANNEL_W-1:0]                        code_channel,
    input logic                                                                    update_valid,
    input slk_gain_imbalance_t                                                     update_imbalance,
    input logic                                                                    settle_skip,
    input logic                                                                    lost_peak,
    input logic                  [TIMEOUTS_INCREMENT_W-1:0]                        timeouts,
    input slk_gain_track_state_t [       GAIN_CHANNELS-1:0]                        state,
    input slk_gain_counts_t      [       GAIN_CHANNELS-1:0]                        last,
    input logic                  [       GAIN_CHANNELS-1:0][CHANNEL_BATCHES_W-1:0] batches,
    input slk_gain_acc_t         [       GAIN_CHANNELS-1:0]                        accumulator,
    input logic                  [       GAIN_CHANNELS-1:0]                        at_limit
);

  localparam int unsigned EVENTS = 35;
  localparam int unsigned ENERGY_LSB = GAIN_TOTAL_LSB - BEAT_W;
  // Clocks from a batch end to its register view and to its update
  localparam int unsigned VIEW_DELAY = L_COUNT;
  localparam int unsigned RESULT_DELAY = L_UPDATE - L_COUNT;

  typedef enum logic [1:0] {
    FRAME_FIRST,
    FRAME_SECOND,
    FRAME_RESYNC
  } frame_e;

  // Record framing
  frame_e              frame_q;
  logic   [BEAT_W-1:0] first_q;
  logic                beat;
  logic                record_done;
  logic                frame_early_last;
  logic                frame_missing_last;
  logic                frame_resync;

  assign beat = s_axis_tvalid && s_axis_tready;
  assign record_done = beat && frame_q == FRAME_SECOND && s_axis_tlast;
  assign frame_early_last = beat && frame_q == FRAME_FIRST && s_axis_tlast && enable;
  assign frame_missing_last = beat && frame_q == FRAME_SECOND && !s_axis_tlast && enable;
  assign frame_resync = beat && frame_q == FRAME_RESYNC && s_axis_tlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_q <= FRAME_FIRST;
    end else if (beat) begin
      case (frame_q)
        FRAME_FIRST: if (!s_axis_tlast) frame_q <= FRAME_SECOND;
        FRAME_SECOND: frame_q <= s_axis_tlast ? FRAME_FIRST : FRAME_RESYNC;
        default: if (s_axis_tlast) frame_q <= FRAME_FIRST;
      endcase
    end
    if (beat && frame_q == FRAME_FIRST) first_q <= s_axis_tdata;
  end

  // Selection and window of each framed record
  logic   [GAIN_CHANNEL_W-1:0] record_channel;
  logic   [  GAIN_CLASS_W-1:0] record_class;
  logic   [  GAIN_FLAGS_W-1:0] record_flags;
  logic                        selected;
  longint                      energy;
  longint                      peak;
  longint                      half_width;
  logic                        window_left;
  logic                        window_right;
  logic                        out_below;
  logic                        out_above;
  logic   [               5:0] edge_hit;

  assign record_channel = first_q[GAIN_CHANNEL_LSB+:GAIN_CHANNEL_W];
  assign record_class = first_q[GAIN_CLASS_LSB+:GAIN_CLASS_W];
  assign record_flags = first_q[GAIN_FLAGS_LSB+:GAIN_FLAGS_W];
  assign selected = record_done && tracking[record_channel]
      && global_settings.class_mask[record_class]
      && (record_flags & global_settings.flag_reject_mask) == '0;

  always_comb begin
    energy = longint'($signed(s_axis_tdata[ENERGY_LSB+:ENERGY_W]));
    peak = longint'($signed(channel_settings[record_channel].peak));
    half_width = longint'(channel_settings[record_channel].half_width);
    window_left = selected && energy >= peak - half_width && energy < peak;
    window_right = selected && energy >= peak && energy < peak + half_width;
    out_below = selected && energy < peak - half_width;
    out_above = selected && energy >= peak + half_width;

    // Edges from P - H - 1 up to P + H
    edge_hit[0] = energy == peak - half_width - 1;
    edge_hit[1] = energy == peak - half_width;
    edge_hit[2] = energy == peak - 1;
    edge_hit[3] = energy == peak;
    edge_hit[4] = energy == peak + half_width - 1;
    edge_hit[5] = energy == peak + half_width;
    if (!selected || half_width == 0) edge_hit = '0;
  end

  // Completed APB writes and their address
  logic                      write_done;
  logic                      refused;
  logic                      misaligned;
  logic                      global_page;
  logic                      counter_page;
  logic                      channel_page;
  logic [GAIN_CHANNEL_W-1:0] write_channel;
  logic [               5:0] channel_offset;
  logic                      unmapped;
  logic                      read_only;
  logic                      write_global;
  logic                      write_setting;
  logic                      write_code;
  logic                      channel_tracked;
  logic [ GAIN_CHANNELS-1:0] track_q;
  logic [ GAIN_CHANNELS-1:0] track_next;
  logic                      track_write;

  assign write_done = psel && penable && pready && pwrite;
  assign refused = write_done && pslverr;
  assign misaligned = paddr[1:0] != 2'b00;
  assign global_page = paddr < GAIN_ADDR_COUNTERS;
  assign counter_page = paddr >= GAIN_ADDR_COUNTERS
      && paddr < GAIN_ADDR_COUNTERS + 16'(8 * GAIN_COUNTER_COUNT);
  assign channel_page = paddr >= GAIN_ADDR_CHANNELS
      && paddr < GAIN_ADDR_CHANNELS + 16'(GAIN_CHANNELS << GAIN_CHANNEL_STRIDE_LOG2);
  assign write_channel = paddr[GAIN_CHANNEL_STRIDE_LOG2+:GAIN_CHANNEL_W];
  assign channel_offset = paddr[GAIN_CHANNEL_STRIDE_LOG2-1:0];
  assign unmapped = !(global_page && paddr <= GAIN_ADDR_TIMEOUT) && !counter_page
      && !(channel_page && channel_offset <= CHANNEL_BATCHES);
  assign read_only = (global_page && paddr <= GAIN_ADDR_VERSION) || counter_page
      || (channel_page && channel_offset >= CHANNEL_LAST && channel_offset <= CHANNEL_BATCHES);
  assign write_global = global_page && paddr >= GAIN_ADDR_POLARITY && paddr <= GAIN_ADDR_TIMEOUT;
  assign write_setting = channel_page && channel_offset <= CHANNEL_CODE_MAX;
  assign write_code = channel_page && channel_offset == CHANNEL_CODE;
  assign channel_tracked = track_q[write_channel];

  // Shadow of TRACK from the writes that complete
  assign track_write = write_done && !pslverr && paddr == GAIN_ADDR_TRACK;

  always_comb begin
    track_next = track_q;
    for (int byte_index = 0; byte_index < GAIN_CHANNELS / 8; byte_index++) begin
      if (pstrb[byte_index]) track_next[8*byte_index+:8] = pwdata[8*byte_index+:8];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) track_q <= '0;
    else if (track_write) track_q <= track_next;
  end

  // Refused writes by kind
  logic refused_unmapped;
  logic refused_misaligned;
  logic refused_read_only;
  logic refused_global;
  logic refused_setting;
  logic refused_code_tracked;
  logic refused_code_limits;
  logic refused_min_above_max;
  logic refused_max_below_min;

  assign refused_misaligned = refused && misaligned;
  assign refused_unmapped = refused && !misaligned && unmapped;
  assign refused_read_only = refused && !misaligned && read_only;
  assign refused_global = refused && !misaligned && write_global && enable;
  assign refused_setting = refused && !misaligned && write_setting && channel_tracked;
  assign refused_code_tracked = refused && !misaligned && write_code && channel_tracked;
  assign refused_code_limits = refused && !misaligned && write_code && !channel_tracked;
  assign refused_min_above_max = refused && !misaligned && channel_page
      && channel_offset == CHANNEL_CODE_MIN && !channel_tracked;
  assign refused_max_below_min = refused && !misaligned && channel_page
      && channel_offset == CHANNEL_CODE_MAX && !channel_tracked;

  // Batch ends as the registers show them, L_COUNT clocks after the record
  logic [GAIN_CHANNELS-1:0][CHANNEL_BATCHES_W-1:0] batches_q;
  logic [GAIN_CHANNELS-1:0]                        batch_seen;
  logic [GAIN_CHANNELS-1:0]                        acting_seen;
  logic [GAIN_CHANNELS-1:0]                        locked_seen;

  always_comb begin
    for (int channel = 0; channel < GAIN_CHANNELS; channel++) begin
      batch_seen[channel] = rst_n && started_q && batches[channel] != batches_q[channel];
      acting_seen[channel] = batch_seen[channel] && !state[channel].locked && !state[channel].guard;
      locked_seen[channel] = batch_seen[channel] && state[channel].locked
          && last[channel].left != last[channel].right;
    end
  end

  always_ff @(posedge clk) batches_q <= batches;

  // TRACK clears and idle channels of the clocks before
  logic [   VIEW_DELAY-1:0][GAIN_CHANNELS-1:0] track_cleared_q;
  logic [   VIEW_DELAY-2:0][GAIN_CHANNELS-1:0] idle_q;
  logic [GAIN_CHANNELS-1:0]                    idle_before;
  logic [GAIN_CHANNELS-1:0]                    track_cleared;
  logic [GAIN_CHANNELS-1:0]                    track_at_batch_end;

  assign track_cleared = track_write ? track_q & ~track_next : '0;
  assign track_at_batch_end = batch_seen & track_cleared_q[VIEW_DELAY-1];

  always_comb begin
    idle_before = '0;
    for (int delay = 0; delay < VIEW_DELAY - 1; delay++) idle_before |= idle_q[delay];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_cleared_q <= '0;
      idle_q <= '0;
    end else begin
      track_cleared_q <= {track_cleared_q[VIEW_DELAY-2:0], track_cleared};
      idle_q <= {idle_q[VIEW_DELAY-3:0], ~tracking};
    end
  end

  // Updates of acting batches: cancelled, or judged in their write clock
  logic          [GAIN_CHANNELS-1:0][2:0] pending_q;
  logic          [GAIN_CHANNELS-1:0]      cancelled;
  logic          [GAIN_CHANNELS-1:0]      result;
  slk_gain_acc_t [GAIN_CHANNELS-1:0]      accumulator_q;
  logic          [GAIN_CHANNELS-1:0]      clamp_min;
  logic          [GAIN_CHANNELS-1:0]      clamp_max;
  logic          [GAIN_CHANNELS-1:0]      clamp_held;

  always_comb begin
    for (int channel = 0; channel < GAIN_CHANNELS; channel++) begin
      cancelled[channel] = (acting_seen[channel] && (idle_before[channel] || !tracking[channel]))
          || (pending_q[channel] >= 3'd2 && !tracking[channel]);
      result[channel] = pending_q[channel] == 3'd1;
    end
  end

  always_comb begin
    for (int channel = 0; channel < GAIN_CHANNELS; channel++) begin
      slk_gain_acc_t low;
      slk_gain_acc_t high;
      low = {channel_settings[channel].code_min, CODE_FRAC_W'(0)};
      high = {channel_settings[channel].code_max, CODE_FRAC_W'(0)};
      clamp_min[channel] = result[channel] && at_limit[channel] && accumulator[channel] == low
          && accumulator_q[channel] >= low;
      clamp_max[channel] = result[channel] && at_limit[channel] && accumulator[channel] == high
          && accumulator_q[channel] <= high;
      clamp_held[channel] = result[channel] && at_limit[channel]
          && accumulator[channel] == accumulator_q[channel]
          && (accumulator_q[channel] < low || accumulator_q[channel] > high);
    end
  end

  always_ff @(posedge clk) begin
    accumulator_q <= accumulator;
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int channel = 0; channel < GAIN_CHANNELS; channel++) begin
        if (acting_seen[channel] && !cancelled[channel]) pending_q[channel] <= 3'(RESULT_DELAY);
        else if (cancelled[channel]) pending_q[channel] <= '0;
        else if (pending_q[channel] != '0) pending_q[channel] <= pending_q[channel] - 3'd1;
      end
    end
  end

  // Acting batch ends two clocks apart
  logic [1:0] acting_q;
  logic       consecutive;

  assign consecutive = acting_seen != '0 && acting_q[1];

  always_ff @(posedge clk) begin
    if (!rst_n) acting_q <= '0;
    else acting_q <= {acting_q[0], acting_seen != '0};
  end

  // Step above MAX_STEP
  longint step;
  logic   slew;

  always_comb begin
    step = longint'(update_imbalance);
    if (step < 0) step = -step;
    step = (step * longint'(global_settings.loop_gain)) >>> global_settings.loop_shift;
    slew = update_valid && step > longint'(global_settings.max_step);
  end

  // Strobes in clock 0 and after a host code write
  logic                      started_q;
  logic                      code_write_q;
  logic [GAIN_CHANNEL_W-1:0] code_channel_q;
  logic                      strobe_clock_zero;
  logic                      code_strobe;

  assign strobe_clock_zero = rst_n && !started_q && gain_strobe == '1;
  assign code_strobe = code_write_q && gain_strobe[code_channel_q];

  always_ff @(posedge clk) begin
    started_q <= rst_n;
    code_write_q <= rst_n && code_write;
    code_channel_q <= code_channel;
  end

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled, and an attempt that
  // looks back needs the clocks it reads out of reset.

  // Cover points
  cover_gain_frame_early_last :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && frame_early_last);
  cover_gain_frame_missing_last :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && frame_missing_last);
  cover_gain_frame_resync :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && frame_resync);
  cover_gain_refused_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && refused_unmapped);
  cover_gain_refused_misaligned :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && refused_misaligned);
  cover_gain_refused_read_only :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && refused_read_only);
  cover_gain_refused_global :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && refused_global);
  cover_gain_refused_setting :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && refused_setting);
  cover_gain_refused_code_tracked :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && refused_code_tracked);
  cover_gain_refused_code_limits :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && refused_code_limits);
  cover_gain_refused_min_above_max :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && refused_min_above_max);
  cover_gain_refused_max_below_min :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && refused_max_below_min);
  cover_gain_window_left :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && window_left);
  cover_gain_window_right :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && window_right);
  cover_gain_out_below :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && out_below);
  cover_gain_out_above :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && out_above);
  cover_gain_edge_below :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && edge_hit[0]);
  cover_gain_edge_left_low :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && edge_hit[1]);
  cover_gain_edge_left_high :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && edge_hit[2]);
  cover_gain_edge_right_low :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && edge_hit[3]);
  cover_gain_edge_right_high :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && edge_hit[4]);
  cover_gain_edge_above :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && edge_hit[5]);
  cover_gain_locked :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && locked_seen != '0);
  cover_gain_clamp_min :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && clamp_min != '0);
  cover_gain_clamp_max :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && clamp_max != '0);
  cover_gain_clamp_held :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && clamp_held != '0);
  cover_gain_slew :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && slew);
  cover_gain_settle_skip :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && settle_skip);
  cover_gain_run_guard :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && lost_peak);
  cover_gain_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && timeouts != '0);
  cover_gain_update_cancelled :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && cancelled != '0);
  cover_gain_consecutive_batch_ends :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && consecutive);
  cover_gain_strobe_clock_zero :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && strobe_clock_zero);
  cover_gain_code_write_strobe :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && code_strobe);
  cover_gain_track_at_batch_end :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && track_at_batch_end != '0);

  // Count for the end of the run
  logic  [EVENTS-1:0] seen;
  int                 counts[EVENTS];
  string              names [EVENTS];

  assign seen = {
    frame_early_last,
    frame_missing_last,
    frame_resync,
    refused_unmapped,
    refused_misaligned,
    refused_read_only,
    refused_global,
    refused_setting,
    refused_code_tracked,
    refused_code_limits,
    refused_min_above_max,
    refused_max_below_min,
    window_left,
    window_right,
    out_below,
    out_above,
    edge_hit[0],
    edge_hit[1],
    edge_hit[2],
    edge_hit[3],
    edge_hit[4],
    edge_hit[5],
    locked_seen != '0,
    clamp_min != '0,
    clamp_max != '0,
    clamp_held != '0,
    slew,
    settle_skip,
    lost_peak,
    timeouts != '0,
    cancelled != '0,
    consecutive,
    strobe_clock_zero,
    code_strobe,
    track_at_batch_end != '0
  };

  initial begin
    names = '{
        "frame_early_last",
        "frame_missing_last",
        "frame_resync",
        "refused_unmapped",
        "refused_misaligned",
        "refused_read_only",
        "refused_global",
        "refused_setting",
        "refused_code_tracked",
        "refused_code_limits",
        "refused_min_above_max",
        "refused_max_below_min",
        "window_left",
        "window_right",
        "out_below",
        "out_above",
        "edge_below",
        "edge_left_low",
        "edge_left_high",
        "edge_right_low",
        "edge_right_high",
        "edge_above",
        "locked",
        "clamp_min",
        "clamp_max",
        "clamp_held",
        "slew",
        "settle_skip",
        "run_guard",
        "timeout",
        "update_cancelled",
        "consecutive_batch_ends",
        "strobe_clock_zero",
        "code_write_strobe",
        "track_at_batch_end"
    };
    for (int index = 0; index < EVENTS; index++) counts[index] = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int index = 0; index < EVENTS; index++) begin
        if (seen[EVENTS-1-index]) counts[index] <= counts[index] + 1;
      end
    end
  end

  final begin
    int    reached;
    string missed;
    reached = 0;
    missed  = "";
    for (int index = 0; index < EVENTS; index++) begin
      if (counts[index] != 0) reached++;
      else missed = {missed, " ", names[index]};
    end
    $display("[tb] cover gain: %0d of %0d points reached, not reached:%s", reached, EVENTS,
             missed.len() == 0 ? " none" : missed);
  end

endmodule
