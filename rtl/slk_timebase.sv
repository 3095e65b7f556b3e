// Time base and sync load

module slk_timebase
  import slk_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 sync_in,
    input  logic                 sync_arm,
    input  logic      [TS_W-1:0] sync_value,
    input  logic                 run,
    input  logic                 idle,
    output slk_time_t            now,
    output logic                 sync_armed,
    output logic                 sync_loaded,
    output logic                 sync_missed
);

  // The synchronized rise is seen in clock t0 + 2, where the load or miss is
  // decided. The loaded value and the status strobes appear in clock t0 + 3.
  localparam int unsigned LOAD_OFFSET = 3;

  // Synchronize and find the rising edge
  logic sync_level;
  logic sync_level_q;
  logic sync_rise;

  slk_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_sync (
      .clk(clk),
      .rst_n(rst_n),
      .async_in(sync_in),
      .sync_out(sync_level)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sync_level_q <= 1'b0;
    end else begin
      sync_level_q <= sync_level;
    end
  end

  assign sync_rise = sync_level && !sync_level_q;

  // Decide on an armed edge
  logic load;
  logic miss;

  always_comb begin
    load = sync_armed && sync_rise && !run && idle;
    miss = sync_armed && sync_rise && !load;
  end

  // Arm, used up by any edge, rearmed by a new strobe
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sync_armed  <= 1'b0;
      sync_loaded <= 1'b0;
      sync_missed <= 1'b0;
    end else begin
      sync_armed  <= sync_arm || (sync_armed && !sync_rise);
      sync_loaded <= load;
      sync_missed <= miss;
    end
  end

  // Count in two halves, or load as if now had held sync_value in clock t0
  // The upper half takes its increment from a register prepared one clock ahead, and the wrap
  // of the lower half is known one clock ahead, so no carry runs through all 64 bits.
  localparam int unsigned HALF_W = TIME_W / 2;
  localparam logic [HALF_W-1:0] LOW_LAST = '1;
  localparam logic [HALF_W-1:0] LOW_OFFSET = LOAD_OFFSET;

  logic [HALF_W-1:0] low_q;
  logic [HALF_W-1:0] high_q;
  logic [HALF_W-1:0] high_plus_one_q;
  logic              wrap_q;
  logic [HALF_W-1:0] load_low;
  logic              load_carry;
  logic [HALF_W-1:0] load_high;
  logic [HALF_W-1:0] load_high_plus_one;

  // Find the carry of the load offset by a compare, beside the adds
  always_comb begin
    load_low = sync_value[HALF_W-1:0] + LOW_OFFSET;
    load_carry = sync_value[HALF_W-1:0] > LOW_LAST - LOW_OFFSET;
    load_high = HALF_W'(sync_value[TS_W-1:HALF_W]) + HALF_W'(load_carry);
    load_high_plus_one = HALF_W'(sync_value[TS_W-1:HALF_W]) + HALF_W'({load_carry, !load_carry});
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_q <= '0;
      high_q <= '0;
      high_plus_one_q <= HALF_W'(1'b1);
      wrap_q <= 1'b0;
    end else if (load) begin
      low_q <= load_low;
      high_q <= load_high;
      high_plus_one_q <= load_high_plus_one;
      wrap_q <= load_low == LOW_LAST;
    end else begin
      low_q <= low_q + 1'b1;
      if (wrap_q) begin
        high_q <= high_plus_one_q;
      end
      high_plus_one_q <= high_q + 1'b1;
      wrap_q <= low_q == LOW_LAST - 1'b1;
    end
  end

  assign now = {high_q, low_q};

endmodule
