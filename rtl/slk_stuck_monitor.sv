// Stuck-bit monitor

module slk_stuck_monitor
  import slk_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                sample_valid,
    input  logic                restart,
    input  logic [SAMPLE_W-1:0] code,
    input  logic                code_valid,
    input  logic [SAMPLE_W-1:0] clear_low,
    input  logic [SAMPLE_W-1:0] clear_high,
    output logic [SAMPLE_W-1:0] stuck_low,
    output logic [SAMPLE_W-1:0] stuck_high
);

  typedef logic [STUCK_WINDOW_LOG2-1:0] position_t;

  localparam position_t WINDOW_LAST = '1;

  position_t                position_q;
  position_t                position;
  logic      [SAMPLE_W-1:0] previous_q;
  logic                     previous_valid_q;
  logic      [SAMPLE_W-1:0] toggled_q;
  logic      [SAMPLE_W-1:0] stuck_low_q;
  logic      [SAMPLE_W-1:0] stuck_high_q;

  logic                     present;
  logic      [SAMPLE_W-1:0] toggled;
  logic      [SAMPLE_W-1:0] last_code;
  logic      [SAMPLE_W-1:0] moved_above;
  logic      [SAMPLE_W-1:0] stuck;
  logic                     window_end;

  // Collect toggles between valid samples of the window, which starts again at an enable clock
  always_comb begin
    position = restart ? '0 : position_q;
    present  = sample_valid && code_valid;
    toggled  = restart ? '0 : toggled_q;
    if (present && previous_valid_q && !restart) begin
      toggled = toggled_q | (code ^ previous_q);
    end
    last_code  = present ? code : previous_q;
    window_end = sample_valid && position == WINDOW_LAST;
  end

  // Report a still bit under a moving one, never the top bit
  always_comb begin
    moved_above[SAMPLE_W-1] = 1'b0;
    for (int bit_index = SAMPLE_W - 2; bit_index >= 0; bit_index--) begin
      moved_above[bit_index] = moved_above[bit_index+1] || toggled[bit_index+1];
    end
    stuck = moved_above & ~toggled;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position_q <= '0;
      previous_valid_q <= 1'b0;
      toggled_q <= '0;
      stuck_low_q <= '0;
      stuck_high_q <= '0;
    end else begin
      if (sample_valid) begin
        position_q <= position + 1'b1;
      end

      if (window_end) begin
        previous_valid_q <= 1'b0;
        toggled_q <= '0;
      end else if (sample_valid) begin
        previous_valid_q <= (previous_valid_q && !restart) || present;
        toggled_q <= toggled;
      end

      // Clear first so that a window end in the same clock still reports
      if (restart) begin
        stuck_low_q  <= '0;
        stuck_high_q <= '0;
      end else if (window_end) begin
        stuck_low_q  <= (stuck_low_q & ~clear_low) | (stuck & ~last_code);
        stuck_high_q <= (stuck_high_q & ~clear_high) | (stuck & last_code);
      end else begin
        stuck_low_q  <= stuck_low_q & ~clear_low;
        stuck_high_q <= stuck_high_q & ~clear_high;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (present) begin
      previous_q <= code;
    end
  end

  assign stuck_low  = stuck_low_q;
  assign stuck_high = stuck_high_q;

endmodule
