// Round-robin arbiter

module slk_arbiter #(
    parameter int unsigned NUM_CHANNELS = 16,
    parameter int unsigned INDEX_W = 4
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [NUM_CHANNELS-1:0] request,
    output logic [NUM_CHANNELS-1:0] grant,
    output logic                    granted,
    output logic [     INDEX_W-1:0] grant_index
);

  // Refuse an index too narrow for the channels
  if (NUM_CHANNELS < 1 || NUM_CHANNELS > (1 << INDEX_W)) begin : gen_bad_index
    $fatal(1, "slk_arbiter: INDEX_W too narrow for NUM_CHANNELS");
  end

  logic [NUM_CHANNELS-1:0] after_last_q;
  logic [NUM_CHANNELS-1:0] masked;
  logic                    masked_any;
  logic [NUM_CHANNELS-1:0] pool;

  // Prefer requests above the last grant, so a requesting channel is granted
  // within NUM_CHANNELS clocks
  always_comb begin
    masked = request & after_last_q;
    masked_any = |masked;
    pool = masked_any ? masked : request;
  end

  // Pick the lowest channel of the pool
  always_comb begin
    grant = '0;
    grant_index = '0;
    for (int channel = NUM_CHANNELS - 1; channel >= 0; channel--) begin
      if (pool[channel]) begin
        grant = '0;
        grant[channel] = 1'b1;
        grant_index = INDEX_W'(channel);
      end
    end
    granted = |request;
  end

  // Mask every channel up to the one granted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_last_q <= '1;
    end else if (granted) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        after_last_q[channel] <= INDEX_W'(channel) > grant_index;
      end
    end
  end

endmodule
