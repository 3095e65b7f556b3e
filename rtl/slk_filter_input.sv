// Filter record input

module slk_filter_input
  import slk_filter_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               s_axis_tvalid,
    output logic                                               s_axis_tready,
    input  logic                           [FILTER_BEAT_W-1:0] s_axis_tdata,
    input  logic                                               s_axis_tlast,
           slk_filter_config_if.input_unit                     settings,
           slk_filter_record_if.source                         records,
           slk_filter_credit_if.input_unit                     credit,
           slk_filter_count_if.input_unit                      count,
           slk_filter_status_if.input_unit                     status
);

  typedef enum logic [1:0] {
    FRAME_FIRST,
    FRAME_SECOND,
    FRAME_RESYNC
  } frame_state_e;

  // Framing
  frame_state_e                       frame_state_q;
  logic                               beat;
  logic                               first_taken;
  logic                               first_discarded;
  logic                               record_done;
  logic                               frame_error;
  logic         [  FILTER_BEAT_W-1:0] first_beat_q;
  logic         [FILTER_RECORD_W-1:0] record;

  // First enabled record since ENABLE was last 0
  logic                               fresh_q;

  // Record to the judge, in the clock after its arrival
  logic                               valid_q;
  logic         [FILTER_RECORD_W-1:0] record_q;
  logic                               enable_q;
  logic                               record_fresh_q;

  // Counter strobes
  logic                               record_in_q;
  logic                               frame_error_q;

  // Take ready from the output credit
  assign s_axis_tready = credit.tready;

  // Frame the beats
  always_comb begin
    beat = s_axis_tvalid && s_axis_tready;
    first_taken = beat && !s_axis_tlast && frame_state_q == FRAME_FIRST;
    first_discarded = beat && !s_axis_tlast && frame_state_q == FRAME_SECOND;
    record_done = beat && s_axis_tlast && frame_state_q == FRAME_SECOND;
    frame_error = beat && ((frame_state_q == FRAME_FIRST && s_axis_tlast)
        || (frame_state_q == FRAME_SECOND && !s_axis_tlast));
    record = {s_axis_tdata, first_beat_q};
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

  // Hold the first beat
  always_ff @(posedge clk) begin
    if (first_taken) begin
      first_beat_q <= s_axis_tdata;
    end
  end

  // Report the held beat to the credit
  assign credit.hold = first_taken;
  assign credit.release_held = first_discarded;
  assign status.holding = frame_state_q == FRAME_SECOND;

  // Track the first enabled record
  always_ff @(posedge clk) begin
    if (!rst_n || !settings.enable) begin
      fresh_q <= 1'b1;
    end else if (record_done) begin
      fresh_q <= 1'b0;
    end
  end

  // Register the record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      enable_q <= 1'b0;
      record_fresh_q <= 1'b0;
    end else begin
      valid_q <= record_done;
      enable_q <= record_done && settings.enable;
      record_fresh_q <= record_done && settings.enable && fresh_q;
    end
  end

  always_ff @(posedge clk) begin
    if (record_done) begin
      record_q <= record;
    end
  end

  assign records.valid  = valid_q;
  assign records.record = record_q;
  assign records.fields = slk_filter_fields(record_q);
  assign records.enable = enable_q;
  assign records.fresh  = record_fresh_q;

  // Strobe the counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_in_q   <= 1'b0;
      frame_error_q <= 1'b0;
    end else begin
      record_in_q   <= record_done;
      frame_error_q <= frame_error;
    end
  end

  assign count.record_in   = record_in_q;
  assign count.frame_error = frame_error_q;

endmodule
