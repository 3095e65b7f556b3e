// Recent pile-up mark onsets

module slk_mark_history
  import slk_pkg::*;
#(
    parameter int unsigned SLOT_W = 3,
    parameter int unsigned HISTORY_W = 7,
    localparam int unsigned HISTORY = 1 << HISTORY_W
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      beat_valid,
    input  slk_tick_t                 beat_tick,
    input  logic                      clear,
    input  logic                      mark_valid,
    input  logic      [HISTORY_W-1:0] mark_onset,
    input  logic                      lookup_valid,
    input  slk_tick_t                 lookup_start,
    input  logic      [   GATE_W-1:0] lookup_length,
    input  logic      [   SLOT_W-1:0] lookup_slot,
    output logic                      hit_valid,
    output logic      [   SLOT_W-1:0] hit_slot
);

  localparam int unsigned STAGES = 4;

  typedef logic [HISTORY_W-1:0] position_t;

  logic      [HISTORY-1:0]             onset_q;
  logic      [ STAGES-1:0]             stage_valid_q;
  logic      [ STAGES-1:0][SLOT_W-1:0] stage_slot_q;
  slk_tick_t                           distance_q;
  logic      [ GATE_W-1:0]             length_q;
  position_t                           first_q;
  position_t                           window_q;
  position_t                           window_first_q;
  position_t                           window_end_q;
  position_t                           mask_first_q;
  logic      [HISTORY-1:0]             at_or_after_first;
  logic      [HISTORY-1:0]             before_end;
  logic      [HISTORY-1:0]             mask_q;

  // Keep one bit per onset tick over the last HISTORY ticks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      onset_q <= '0;
    end else begin
      for (int position = 0; position < HISTORY; position++) begin
        if (mark_valid && mark_onset == position_t'(position)) begin
          onset_q[position] <= 1'b1;
        end else if (clear || (beat_valid && beat_tick[HISTORY_W-1:0] == position_t'(position))) begin
          onset_q[position] <= 1'b0;
        end
      end
    end
  end

  // Pipeline tags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[STAGES-2:0], lookup_valid};
    end
  end

  always_ff @(posedge clk) begin
    stage_slot_q <= {stage_slot_q[STAGES-2:0], lookup_slot};
  end

  // Measure how far the gate start lies behind the current tick
  always_ff @(posedge clk) begin
    distance_q <= beat_tick - lookup_start;
    length_q <= lookup_length;
    first_q <= lookup_start[HISTORY_W-1:0];
  end

  // Search only ticks already seen, at most HISTORY - 1 of them
  always_ff @(posedge clk) begin
    window_first_q <= first_q;
    if (distance_q >= slk_tick_t'(HISTORY - 1) && length_q >= GATE_W'(HISTORY - 1)) begin
      window_q <= position_t'(HISTORY - 1);
    end else if (slk_tick_t'(length_q) < distance_q) begin
      window_q <= position_t'(length_q);
    end else begin
      window_q <= position_t'(distance_q);
    end
  end

  // Turn the window into a circular mask
  always_ff @(posedge clk) begin
    window_end_q <= window_first_q + window_q;
    mask_first_q <= window_first_q;
  end

  always_comb begin
    for (int position = 0; position < HISTORY; position++) begin
      at_or_after_first[position] = position_t'(position) >= mask_first_q;
      before_end[position] = position_t'(position) < window_end_q;
    end
  end

  always_ff @(posedge clk) begin
    if (window_end_q > mask_first_q) begin
      mask_q <= at_or_after_first & before_end;
    end else begin
      mask_q <= at_or_after_first | before_end;
    end
  end

  assign hit_valid = stage_valid_q[STAGES-1] && |(onset_q & mask_q);
  assign hit_slot  = stage_slot_q[STAGES-1];

endmodule
