// Filter cover points judged from the ports

// Width of the per-channel counts of the build under test
`ifdef SLK_TB_CHANNEL_COUNT_W
`define SLK_TB_FILTER_COVER_COUNT_W `SLK_TB_CHANNEL_COUNT_W
`else
`define SLK_TB_FILTER_COVER_COUNT_W 32
`endif

module slk_tb_filter_cover (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axis_tvalid,
    input logic         s_axis_tready,
    input logic [127:0] s_axis_tdata,
    input logic         s_axis_tlast,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic [ 15:0] paddr,
    input logic [ 31:0] pwdata,
    input logic [  3:0] pstrb,
    input logic         pready,
    input logic         pslverr
);

  localparam int unsigned CHANNELS = 16;
  localparam int unsigned KEY_W = 70;
  localparam int unsigned DEADLINE_W = KEY_W + 1;
  localparam int unsigned COUNT_W = `SLK_TB_FILTER_COVER_COUNT_W;
  localparam longint unsigned COUNT_MAX = (64'd1 << COUNT_W) - 1;
  localparam longint L_JUDGE = 4;
  localparam logic [1:0] OFF = 2'd0;

  typedef enum logic [1:0] {
    FRAME_FIRST,
    FRAME_SECOND,
    FRAME_RESYNC
  } frame_e;

  // Register copies from the completed writes
  logic                             enable;
  logic            [           1:0] xt_action;
  logic            [           1:0] veto_action;
  logic            [          31:0] xt_window;
  logic            [          31:0] veto_window;
  logic            [           3:0] source_class;
  logic            [           3:0] target_class;
  logic            [          15:0] source_reject;
  logic            [          15:0] veto_reject;
  logic            [          15:0] veto_channels;
  logic            [          15:0] neighbors              [CHANNELS];

  // Rule state as the specification gives it
  frame_e                           frame;
  logic                             after_record;
  logic            [         127:0] held;
  logic            [DEADLINE_W-1:0] deadline               [CHANNELS];
  logic            [  CHANNELS-1:0] deadline_open;
  logic            [  CHANNELS-1:0] deadline_marked;
  longint                           source_clock           [CHANNELS];
  logic            [DEADLINE_W-1:0] veto_deadline;
  logic                             veto_open;
  logic            [     KEY_W-1:0] previous_key;
  logic                             fresh;
  longint                           clock;
  longint                           last_enabled_arrival;
  longint                           last_arrival;
  longint unsigned                  channel_marks          [CHANNELS];

  // Events of the clock before, for the cover properties
  logic                             hit_crosstalk_end;
  logic                             hit_crosstalk_beyond;
  logic                             hit_veto_end;
  logic                             hit_veto_beyond;
  logic                             hit_both_rules;
  logic            [           8:0] hit_actions;
  logic                             hit_order_error;
  logic                             hit_order_error_source;
  logic                             hit_order_error_veto;
  logic                             hit_equal_keys;
  logic                             hit_self_neighbor;
  logic                             hit_two_clocks;
  logic                             hit_chain;
  logic                             hit_frame_early;
  logic                             hit_frame_missing;
  logic                             hit_frame_stray;
  logic                             hit_enable_cleared;
  logic                             hit_enable_set;
  logic                             hit_refused_in_judge;
  logic                             hit_saturated;

  int                               counts                 [      20];

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data, input logic [3:0] strobe);
    logic [31:0] value;
    for (int index = 0; index < 4; index++) begin
      value[8*index+:8] = strobe[index] ? data[8*index+:8] : old[8*index+:8];
    end
    return value;
  endfunction

  function automatic logic is_setting(input logic [15:0] address);
    return address[1:0] == 2'b00 && (address >= 16'h0010 && address <= 16'h0030 ||
                                     address >= 16'h0100 && address <= 16'h013C);
  endfunction

  function automatic logic [31:0] register_value(input logic [15:0] address);
    case (address)
      16'h0008: return {31'd0, enable};
      16'h0010: return {30'd0, xt_action};
      16'h0014: return {30'd0, veto_action};
      16'h0018: return xt_window;
      16'h001C: return veto_window;
      16'h0020: return {28'd0, source_class};
      16'h0024: return {28'd0, target_class};
      16'h0028: return {16'd0, source_reject};
      16'h002C: return {16'd0, veto_reject};
      16'h0030: return {16'd0, veto_channels};
      default:  return {16'd0, neighbors[address[5:2]]};
    endcase
  endfunction

  // Follow the registers, the framing and the rules. The state is this block's own working
  // copy, updated in order within the clock.
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    logic [          31:0] merged;
    int                    pair;
    logic                  record;
    logic [     KEY_W-1:0] key;
    logic [           3:0] channel;
    logic [           1:0] klass;
    logic [          15:0] flags;
    logic                  order_error;
    logic                  crosstalk;
    logic                  vetoed;
    logic                  on_veto;
    logic                  is_source;
    logic                  is_veto;
    logic                  at_end;
    logic                  beyond;
    logic                  veto_end;
    logic                  veto_beyond;
    logic                  self_hit;
    logic                  two_hit;
    logic                  chain_hit;
    logic [DEADLINE_W-1:0] limit;

    {hit_crosstalk_end, hit_crosstalk_beyond, hit_veto_end, hit_veto_beyond, hit_both_rules} <= '0;
    {hit_order_error, hit_order_error_source, hit_order_error_veto, hit_equal_keys, hit_self_neighbor} <= '0;
    {hit_two_clocks, hit_chain, hit_frame_early, hit_frame_missing, hit_frame_stray} <= '0;
    {hit_enable_cleared, hit_enable_set, hit_refused_in_judge, hit_saturated} <= '0;
    hit_actions <= '0;

    if (!rst_n) begin
      enable = 1'b0;
      xt_action = 2'd1;
      veto_action = 2'd1;
      xt_window = 32'd960;
      veto_window = 32'd38400;
      source_class = 4'h2;
      target_class = 4'h2;
      source_reject = 16'h02E9;
      veto_reject = 16'h0200;
      veto_channels = '0;
      for (int index = 0; index < CHANNELS; index++) begin
        neighbors[index] = '0;
        channel_marks[index] = 0;
      end
      frame = FRAME_FIRST;
      after_record = 1'b0;
      deadline_open = '0;
      deadline_marked = '0;
      veto_open = 1'b0;
      fresh = 1'b1;
      clock = 0;
      last_enabled_arrival = -100;
      last_arrival = -100;
    end else begin
      // Record framing on the transferred beats
      record = 1'b0;
      if (s_axis_tvalid && s_axis_tready) begin
        case (frame)
          FRAME_FIRST: begin
            if (s_axis_tlast) begin
              hit_frame_early <= 1'b1;
              if (after_record) hit_frame_stray <= 1'b1;
            end else begin
              held  = s_axis_tdata;
              frame = FRAME_SECOND;
            end
          end
          FRAME_SECOND: begin
            if (s_axis_tlast) begin
              record = 1'b1;
              frame  = FRAME_FIRST;
            end else begin
              hit_frame_missing <= 1'b1;
              frame = FRAME_RESYNC;
            end
          end
          default: if (s_axis_tlast) frame = FRAME_FIRST;
        endcase
        after_record = record;
      end

      if (record) last_arrival = clock;

      // The rules on an enabled record, against the state before it
      if (record && enable) begin
        key = {held[127:112], held[47:0], held[53:48]};
        channel = held[59:56];
        klass = held[86:85];
        flags = held[103:88];
        order_error = !fresh && key < previous_key;
        if (fresh || order_error) begin
          deadline_open = '0;
          veto_open = 1'b0;
        end
        on_veto = veto_channels[channel];
        crosstalk = 1'b0;
        at_end = 1'b0;
        beyond = 1'b0;
        self_hit = 1'b0;
        two_hit = 1'b0;
        chain_hit = 1'b0;
        if (!on_veto && target_class[klass]) begin
          for (int index = 0; index < CHANNELS; index++) begin
            if (neighbors[channel][index] && deadline_open[index]) begin
              if ({1'b0, key} <= deadline[index]) begin
                crosstalk = 1'b1;
                if (index == int'(channel)) self_hit = 1'b1;
                if (source_clock[index] == clock - 2) two_hit = 1'b1;
                if (deadline_marked[index]) chain_hit = 1'b1;
              end
              if ({1'b0, key} == deadline[index]) at_end = 1'b1;
              if ({1'b0, key} == deadline[index] + DEADLINE_W'(1)) beyond = 1'b1;
            end
          end
        end
        vetoed = !on_veto && veto_open && {1'b0, key} <= veto_deadline;
        veto_end = !on_veto && veto_open && {1'b0, key} == veto_deadline;
        veto_beyond = !on_veto && veto_open && {1'b0, key} == veto_deadline + DEADLINE_W'(1);

        hit_crosstalk_end <= at_end;
        hit_crosstalk_beyond <= beyond && !crosstalk;
        hit_veto_end <= veto_end;
        hit_veto_beyond <= veto_beyond;
        hit_both_rules <= crosstalk && vetoed;
        pair = 3 * int'(xt_action) + int'(veto_action);
        if (crosstalk && vetoed && pair < 9) hit_actions[pair] <= 1'b1;
        hit_order_error <= order_error;
        hit_equal_keys <= crosstalk && !fresh && key == previous_key;
        hit_self_neighbor <= self_hit;
        hit_two_clocks <= two_hit;
        hit_chain <= chain_hit;

        // Per-channel counts and their saturation
        if (crosstalk && xt_action != OFF) begin
          channel_marks[channel] = channel_marks[channel] + 1;
          if (channel_marks[channel] == COUNT_MAX + 1) hit_saturated <= 1'b1;
        end

        // Own update
        is_source = !on_veto && source_class[klass] && (flags & source_reject) == '0;
        is_veto   = on_veto && (flags & veto_reject) == '0;
        hit_order_error_source <= order_error && is_source;
        hit_order_error_veto   <= order_error && is_veto;
        if (is_source) begin
          limit = {1'b0, key} + DEADLINE_W'(xt_window);
          deadline[channel] = limit;
          deadline_open[channel] = 1'b1;
          deadline_marked[channel] = crosstalk;
          source_clock[channel] = clock;
        end
        if (is_veto) begin
          veto_deadline = {1'b0, key} + DEADLINE_W'(veto_window);
          veto_open = 1'b1;
        end
        previous_key = key;
        fresh = 1'b0;
        last_enabled_arrival = clock;
      end

      // Completed writes take effect from the next clock
      if (psel && penable && pready && pwrite) begin
        if (pslverr && !enable && is_setting(paddr) && clock - 1 <= last_enabled_arrival + L_JUDGE) begin
          hit_refused_in_judge <= 1'b1;
        end
        if (!pslverr) begin
          merged = merge(register_value(paddr), pwdata, pstrb);
          if (paddr == 16'h0008 && merged[0] != enable) begin
            if (merged[0] && clock - 1 < last_arrival + L_JUDGE) hit_enable_set <= 1'b1;
            if (!merged[0] && clock - 1 < last_enabled_arrival + L_JUDGE) hit_enable_cleared <= 1'b1;
          end
          case (paddr)
            16'h0008: enable = merged[0];
            16'h0010: xt_action = merged[1:0];
            16'h0014: veto_action = merged[1:0];
            16'h0018: xt_window = merged;
            16'h001C: veto_window = merged;
            16'h0020: source_class = merged[3:0];
            16'h0024: target_class = merged[3:0];
            16'h0028: source_reject = merged[15:0];
            16'h002C: veto_reject = merged[15:0];
            16'h0030: veto_channels = merged[15:0];
            default:  if (is_setting(paddr)) neighbors[paddr[5:2]] = merged[15:0];
          endcase
        end
      end

      // A clock with ENABLE at 0 makes the next enabled record the first
      if (!enable) fresh = 1'b1;
      clock = clock + 1;
    end
  end

  // verilator lint_on BLKSEQ

  // Cover points
  cover_crosstalk_window_end :
  cover property (@(posedge clk) hit_crosstalk_end);
  cover_crosstalk_beyond_end :
  cover property (@(posedge clk) hit_crosstalk_beyond);
  cover_veto_window_end :
  cover property (@(posedge clk) hit_veto_end);
  cover_veto_beyond_end :
  cover property (@(posedge clk) hit_veto_beyond);
  cover_both_rules :
  cover property (@(posedge clk) hit_both_rules);
  cover_actions_off_off :
  cover property (@(posedge clk) hit_actions[0]);
  cover_actions_off_tag :
  cover property (@(posedge clk) hit_actions[1]);
  cover_actions_off_drop :
  cover property (@(posedge clk) hit_actions[2]);
  cover_actions_tag_off :
  cover property (@(posedge clk) hit_actions[3]);
  cover_actions_tag_tag :
  cover property (@(posedge clk) hit_actions[4]);
  cover_actions_tag_drop :
  cover property (@(posedge clk) hit_actions[5]);
  cover_actions_drop_off :
  cover property (@(posedge clk) hit_actions[6]);
  cover_actions_drop_tag :
  cover property (@(posedge clk) hit_actions[7]);
  cover_actions_drop_drop :
  cover property (@(posedge clk) hit_actions[8]);
  cover_order_error :
  cover property (@(posedge clk) hit_order_error);
  cover_order_error_source :
  cover property (@(posedge clk) hit_order_error_source);
  cover_order_error_veto :
  cover property (@(posedge clk) hit_order_error_veto);
  cover_equal_keys :
  cover property (@(posedge clk) hit_equal_keys);
  cover_self_neighbor :
  cover property (@(posedge clk) hit_self_neighbor);
  cover_neighbor_two_clocks :
  cover property (@(posedge clk) hit_two_clocks);
  cover_chain_three :
  cover property (@(posedge clk) hit_chain);
  cover_frame_early_last :
  cover property (@(posedge clk) hit_frame_early);
  cover_frame_missing_last :
  cover property (@(posedge clk) hit_frame_missing);
  cover_frame_stray_between :
  cover property (@(posedge clk) hit_frame_stray);
  cover_enable_cleared_in_judge :
  cover property (@(posedge clk) hit_enable_cleared);
  cover_enable_set_in_judge :
  cover property (@(posedge clk) hit_enable_set);
  cover_refused_in_judge :
  cover property (@(posedge clk) hit_refused_in_judge);
  cover_channel_saturated :
  cover property (@(posedge clk) hit_saturated);

  // Cover counts for the end of the run, from a known start in four states
  initial begin
    {hit_crosstalk_end, hit_crosstalk_beyond, hit_veto_end, hit_veto_beyond, hit_both_rules} = '0;
    {hit_order_error, hit_order_error_source, hit_order_error_veto, hit_equal_keys, hit_self_neighbor} = '0;
    {hit_two_clocks, hit_chain, hit_frame_early, hit_frame_missing, hit_frame_stray} = '0;
    {hit_enable_cleared, hit_enable_set, hit_refused_in_judge, hit_saturated} = '0;
    hit_actions = '0;
    for (int index = 0; index < 20; index++) counts[index] = 0;
  end

  always @(posedge clk) begin
    counts[0]  <= counts[0] + 32'(hit_crosstalk_end);
    counts[1]  <= counts[1] + 32'(hit_crosstalk_beyond);
    counts[2]  <= counts[2] + 32'(hit_veto_end);
    counts[3]  <= counts[3] + 32'(hit_veto_beyond);
    counts[4]  <= counts[4] + 32'(hit_both_rules);
    counts[5]  <= counts[5] + 32'(hit_order_error);
    counts[6]  <= counts[6] + 32'(hit_order_error_source);
    counts[7]  <= counts[7] + 32'(hit_order_error_veto);
    counts[8]  <= counts[8] + 32'(hit_equal_keys);
    counts[9]  <= counts[9] + 32'(hit_self_neighbor);
    counts[10] <= counts[10] + 32'(hit_two_clocks);
    counts[11] <= counts[11] + 32'(hit_chain);
    counts[12] <= counts[12] + 32'(hit_frame_early);
    counts[13] <= counts[13] + 32'(hit_frame_missing);
    counts[14] <= counts[14] + 32'(hit_frame_stray);
    counts[15] <= counts[15] + 32'(hit_enable_cleared);
    counts[16] <= counts[16] + 32'(hit_enable_set);
    counts[17] <= counts[17] + 32'(hit_refused_in_judge);
    counts[18] <= counts[18] + 32'(hit_saturated);
    counts[19] <= counts[19] + 32'($countones(hit_actions));
  end

  final begin
    $display("[tb] cover filter rules: window ends %0d/%0d, one above %0d/%0d, both rules %0d, action pairs %0d",
             counts[0], counts[2], counts[1], counts[3], counts[4], counts[19]);
    $display("[tb] cover filter rules: order errors %0d (%0d sources, %0d paddles), equal keys %0d, own mask %0d",
             counts[5], counts[6], counts[7], counts[8], counts[9]);
    $display("[tb] cover filter rules: two clocks %0d, chains %0d, framing errors %0d early, %0d missing, %0d stray",
             counts[10], counts[11], counts[12], counts[13], counts[14]);
    $display(
        "[tb] cover filter rules: ENABLE cleared %0d and set %0d in the judge, %0d refused in the judge, %0d saturated",
        counts[15], counts[16], counts[17], counts[18]);
  end

endmodule
