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

  // Count, or load as if now had held sync_value in clock t0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else if (load) begin
      now <= TIME_W'(sync_value) + TIME_W'(LOAD_OFFSET);
    end else begin
      now <= now + 1'b1;
    end
  end

endmodule
