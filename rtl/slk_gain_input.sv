// Gain engine record input

module slk_gain_input
  import slk_pkg::BEAT_W;
  import slk_gain_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                s_axis_tvalid,
    output logic                                s_axis_tready,
    input  logic                   [BEAT_W-1:0] s_axis_tdata,
    input  logic                                s_axis_tlast,
           slk_gain_config_if.input_unit        settings,
           slk_gain_hit_if.source               hit,
           slk_gain_count_if.input_unit         count
);

  localparam int unsigned TOTAL_BEAT_LSB = GAIN_TOTAL_LSB - BEAT_W;
  localparam int unsigned STROBE_DELAY = L_COUNT - 1;
  localparam int unsigned LOW_W = BOUND_W / 2;
  localparam int unsigned HIGH_W = BOUND_W - LOW_W;
  localparam int unsigned FIELD_HIGH_W = ENERGY_W - LOW_W;

  typedef enum logic [1:0] {
    FRAME_FIRST,
    FRAME_SECOND,
    FRAME_RESYNC
  } frame_state_e;

  typedef logic signed [BOUND_W-1:0] bound_t;
  typedef logic signed [HIGH_W-1:0] bound_high_t;

  // Framing
  frame_state_e                           frame_state_q;
  logic                                   beat;
  logic                                   record_done;
  logic                                   frame_error;
  logic              [GAIN_CHANNEL_W-1:0] first_channel_q;
  logic              [  GAIN_CLASS_W-1:0] first_class_q;
  logic              [  GAIN_FLAGS_W-1:0] first_flags_q;

  // Selection in the record's clock
  logic                                   selected;
  logic signed       [      ENERGY_W-1:0] peak;
  logic              [  HALF_WIDTH_W-1:0] half_width;
  logic              [         LOW_W-1:0] lower_low;
  logic                                   lower_borrow;
  logic              [         LOW_W-1:0] upper_low;
  logic                                   upper_carry;

  // Stage 1: high halves of the window bounds
  logic                                   s1_selected_q;
  logic              [GAIN_CHANNEL_W-1:0] s1_channel_q;
  logic signed       [      ENERGY_W-1:0] s1_energy_q;
  logic signed       [      ENERGY_W-1:0] s1_peak_q;
  logic              [  FIELD_HIGH_W-1:0] s1_half_width_high_q;
  logic              [         LOW_W-1:0] s1_lower_low_q;
  logic                                   s1_lower_borrow_q;
  logic              [         LOW_W-1:0] s1_upper_low_q;
  logic                                   s1_upper_carry_q;

  // Stage 2: compares
  logic                                   s2_selected_q;
  logic              [GAIN_CHANNEL_W-1:0] s2_channel_q;
  bound_t                                 s2_energy_q;
  bound_t                                 s2_peak_q;
  bound_t                                 s2_lower_q;
  bound_t                                 s2_upper_q;
  logic                                   in_left;
  logic                                   in_right;

  // Hit and counter strobes
  logic                                   hit_valid_q;
  logic              [GAIN_CHANNEL_W-1:0] hit_channel_q;
  slk_gain_side_e                         hit_side_q;
  logic              [  STROBE_DELAY-1:0] record_delay_q;
  logic              [  STROBE_DELAY-1:0] selected_delay_q;
  logic              [  STROBE_DELAY-1:0] frame_error_delay_q;

  // Ignore the record fields the engine does not use
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                   unused_fields;
  assign unused_fields = ^s_axis_tdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // Accept every beat out of reset
  // The port must be high in the first clock after reset, which no flop behind a
  // synchronous reset can give, so it follows the reset input as the analyzer's does.
  assign s_axis_tready = rst_n;

  // Frame the beats
  always_comb begin
    beat = s_axis_tvalid && s_axis_tready;
    record_done = beat && s_axis_tlast && frame_state_q == FRAME_SECOND;
    frame_error = beat && ((frame_state_q == FRAME_FIRST && s_axis_tlast)
        || (frame_state_q == FRAME_SECOND && !s_axis_tlast));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_state_q <= FRAME_FIRST;
    end else if (beat) begin
      case (frame_state_q)
        FRAME_FIRST: frame_state_q <= s_axis_tlast ? FRAME_FIRST : FRAME_SECOND;
        FRAME_SECOND: frame_state_q <= s_axis_tlast ? FRAME_FIRST : FRAME_RESYNC;
        default: frame_state_q <= s_axis_tlast ? FRAME_FIRST : FRAME_RESYNC;
      endcase
    end
  end

  // Hold the fields of a first beat
  always_ff @(posedge clk) begin
    if (beat && !s_axis_tlast && frame_state_q == FRAME_FIRST) begin
      first_channel_q <= s_axis_tdata[GAIN_CHANNEL_LSB+:GAIN_CHANNEL_W];
      first_class_q <= s_axis_tdata[GAIN_CLASS_LSB+:GAIN_CLASS_W];
      first_flags_q <= s_axis_tdata[GAIN_FLAGS_LSB+:GAIN_FLAGS_W];
    end
  end

  // Select the record with the settings of its own clock
  always_comb begin
    selected = record_done && settings.tracking[first_channel_q]
        && settings.global_settings.class_mask[first_class_q]
        && (first_flags_q & settings.global_settings.flag_reject_mask) == '0;
    peak = settings.channel_settings[first_channel_q].peak;
    half_width = settings.channel_settings[first_channel_q].half_width;
  end

  // Form the low halves of both bounds
  always_comb begin
    {lower_borrow, lower_low} = {1'b0, peak[LOW_W-1:0]} - {1'b0, half_width[LOW_W-1:0]};
    {upper_carry, upper_low} = {1'b0, peak[LOW_W-1:0]} + {1'b0, half_width[LOW_W-1:0]};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_selected_q <= 1'b0;
    end else begin
      s1_selected_q <= selected;
    end
  end

  always_ff @(posedge clk) begin
    s1_channel_q <= first_channel_q;
    s1_energy_q <= s_axis_tdata[TOTAL_BEAT_LSB+:ENERGY_W];
    s1_peak_q <= peak;
    s1_half_width_high_q <= half_width[HALF_WIDTH_W-1:LOW_W];
    s1_lower_low_q <= lower_low;
    s1_lower_borrow_q <= lower_borrow;
    s1_upper_low_q <= upper_low;
    s1_upper_carry_q <= upper_carry;
  end

  // Finish both bounds exactly with the high halves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_selected_q <= 1'b0;
    end else begin
      s2_selected_q <= s1_selected_q;
    end
  end

  always_ff @(posedge clk) begin
    s2_channel_q <= s1_channel_q;
    s2_energy_q <= BOUND_W'(s1_energy_q);
    s2_peak_q <= BOUND_W'(s1_peak_q);
    s2_lower_q <= {
      bound_high_t'($signed(s1_peak_q[ENERGY_W-1:LOW_W])) - bound_high_t'({2'b00, s1_half_width_high_q})
          - bound_high_t'({1'b0, s1_lower_borrow_q}),
      s1_lower_low_q
    };
    s2_upper_q <= {
      bound_high_t'($signed(s1_peak_q[ENERGY_W-1:LOW_W])) + bound_high_t'({2'b00, s1_half_width_high_q})
          + bound_high_t'({1'b0, s1_upper_carry_q}),
      s1_upper_low_q
    };
  end

  // Compare the energy with the bounds
  always_comb begin
    in_left = s2_energy_q >= s2_lower_q && s2_energy_q < s2_peak_q;
    in_right = s2_energy_q >= s2_peak_q && s2_energy_q < s2_upper_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_valid_q <= 1'b0;
    end else begin
      hit_valid_q <= s2_selected_q;
    end
  end

  always_ff @(posedge clk) begin
    hit_channel_q <= s2_channel_q;
    if (in_left) begin
      hit_side_q <= SIDE_LEFT;
    end else if (in_right) begin
      hit_side_q <= SIDE_RIGHT;
    end else begin
      hit_side_q <= SIDE_OUT;
    end
  end

  assign hit.valid = hit_valid_q;
  assign hit.channel = hit_channel_q;
  assign hit.side = hit_side_q;

  // Strobe the counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_delay_q <= '0;
      selected_delay_q <= '0;
      frame_error_delay_q <= '0;
    end else begin
      record_delay_q <= {record_delay_q[STROBE_DELAY-2:0], record_done && settings.enable};
      selected_delay_q <= {selected_delay_q[STROBE_DELAY-2:0], selected};
      frame_error_delay_q <= {frame_error_delay_q[STROBE_DELAY-2:0], frame_error && settings.enable};
    end
  end

  assign count.record = record_delay_q[STROBE_DELAY-1];
  assign count.selected = selected_delay_q[STROBE_DELAY-1];
  assign count.frame_error = frame_error_delay_q[STROBE_DELAY-1];

endmodule
