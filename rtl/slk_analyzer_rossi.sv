// Rossi-alpha engine

module slk_analyzer_rossi
  import slk_analyzer_pkg::*;
(
    input logic clk,
    input logic rst_n,

    slk_analyzer_control_if.rossi control,

    slk_analyzer_read_if.reader trigger,

    slk_analyzer_increment_if.source rossi
);

  localparam int unsigned KEEP_W = ROSSI_BIN_W + ROSSI_SHIFT_MAX;
  localparam int unsigned DIFFERENCE_W = BREAK_GAP_LOG2 + $clog2(ROSSI_WINDOW) + 1;

  typedef logic [DIFFERENCE_W-1:0] difference_t;

  typedef logic [ROSSI_WINDOW-1:0] slot_mask_t;

  // Bin width and window reach
  logic        [ROSSI_SHIFT_W-1:0] shift_q;
  difference_t                     reach_q;

  always_ff @(posedge clk) begin
    if (control.config_active.rossi_shift > ROSSI_SHIFT_W'(ROSSI_SHIFT_MAX)) begin
      shift_q <= ROSSI_SHIFT_W'(ROSSI_SHIFT_MAX);
      reach_q <= difference_t'(1) << (ROSSI_BIN_W + ROSSI_SHIFT_MAX);
    end else begin
      shift_q <= control.config_active.rossi_shift;
      reach_q <= difference_t'(1) << (ROSSI_BIN_W + 32'(control.config_active.rossi_shift));
    end
  end

  // Trigger stage
  logic                                            trigger_valid_q;
  logic                                            trigger_break_q;
  logic                                            trigger_counted_q;
  difference_t                                     trigger_time_q;

  // Window of reach limits, newest in slot 0
  difference_t [ROSSI_WINDOW-1:0]                  window_limit_q;
  slot_mask_t                                      window_valid_q;

  // Hits of the trigger being sent
  logic                                            hits_valid_q;
  logic                                            hits_counted_q;
  logic                                            hits_truncated_q;
  slot_mask_t                                      hit_q;
  logic        [ROSSI_WINDOW-1:0][ROSSI_BIN_W-1:0] bin_q;

  difference_t [ROSSI_WINDOW-1:0]                  difference;
  logic        [ROSSI_WINDOW-1:0][     KEEP_W-1:0] kept;
  slot_mask_t                                      hit_d;
  logic        [ROSSI_WINDOW-1:0][ROSSI_BIN_W-1:0] bin_d;
  slot_mask_t                                      lowest;
  slot_mask_t                                      remaining;
  logic                                            fire;
  logic                                            hits_finish;
  logic                                            advance;
  logic                                            take;

  // Form every difference at once
  // The window keeps each event's time plus the reach, so a hit is the sign
  // of one subtract and its bin the low bits, the reach being a whole number
  // of 512 bins. Every gap inside the window is below the break gap, so the
  // subtract is exact on DIFFERENCE_W bits. A break trigger sees an empty
  // window and has no hits.
  always_comb begin
    for (int slot = 0; slot < ROSSI_WINDOW; slot++) begin
      difference[slot] = trigger_time_q - window_limit_q[slot];
      kept[slot] = difference[slot][KEEP_W-1:0];
      hit_d[slot] = window_valid_q[slot] && !trigger_break_q && difference[slot][DIFFERENCE_W-1];
      bin_d[slot] = ROSSI_BIN_W'(kept[slot] >> shift_q);
    end
  end

  // Offer the lowest remaining hit
  always_comb begin
    lowest = hit_q & (~hit_q + slot_mask_t'(1));
    remaining = hit_q & ~lowest;
    rossi.bin = '0;
    for (int slot = 0; slot < ROSSI_WINDOW; slot++) begin
      rossi.bin |= lowest[slot] ? bin_q[slot] : '0;
    end
    rossi.valid = hits_valid_q && hits_counted_q && hit_q != '0;
    fire = rossi.valid && rossi.ready;
    hits_finish = hits_valid_q && (!hits_counted_q || hit_q == '0 || (fire && remaining == '0));
  end

  // Move a trigger on when the sender is free
  always_comb begin
    advance = trigger_valid_q && (!hits_valid_q || hits_finish);
    take = control.enable && trigger.valid && (!trigger_valid_q || advance);
    trigger.ready = take;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !control.enable) begin
      trigger_valid_q <= 1'b0;
      hits_valid_q <= 1'b0;
      hits_counted_q <= 1'b0;
      hits_truncated_q <= 1'b0;
      hit_q <= '0;
      window_valid_q <= '0;
    end else begin
      if (take) begin
        trigger_valid_q <= 1'b1;
      end else if (advance) begin
        trigger_valid_q <= 1'b0;
      end

      if (advance) begin
        hits_valid_q <= 1'b1;
        hits_counted_q <= trigger_counted_q;
        hits_truncated_q <= hit_d[ROSSI_WINDOW-1];
        hit_q <= hit_d;
        window_valid_q <= trigger_break_q ? slot_mask_t'(1) : {window_valid_q[ROSSI_WINDOW-2:0], 1'b1};
      end else if (hits_finish) begin
        hits_valid_q <= 1'b0;
        hit_q <= '0;
      end else if (fire) begin
        hit_q <= remaining;
      end
    end
  end

  // Load the trigger and shift the window
  always_ff @(posedge clk) begin
    if (take) begin
      trigger_break_q <= trigger.entry.break_mark;
      trigger_counted_q <= trigger.entry.counted;
      trigger_time_q <= trigger.entry.time_units[DIFFERENCE_W-1:0];
    end
    if (advance) begin
      window_limit_q <= {window_limit_q[ROSSI_WINDOW-2:0], trigger_time_q + reach_q};
      bin_q <= bin_d;
    end
  end

  // Count pairs and finished triggers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      control.rossi_pair <= 1'b0;
      control.rossi_truncated <= 1'b0;
      control.rossi_done <= 1'b0;
    end else begin
      control.rossi_pair <= control.enable && fire;
      control.rossi_truncated <= control.enable && hits_finish && hits_counted_q && hits_truncated_q;
      control.rossi_done <= control.enable && hits_finish && hits_counted_q;
    end
  end

endmodule
