// Synchronizer

module slk_sync #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 2
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] async_in,
    output logic [WIDTH-1:0] sync_out
);

  // Refuse a chain too short to settle
  if (STAGES < 2) begin : gen_bad_stages
    $fatal(1, "slk_sync: STAGES must be 2 or more");
  end

  logic [WIDTH-1:0] stage[STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < STAGES; index++) begin
        stage[index] <= '0;
      end
    end else begin
      stage[0] <= async_in;
      for (int index = 1; index < STAGES; index++) begin
        stage[index] <= stage[index-1];
      end
    end
  end

  assign sync_out = stage[STAGES-1];

endmodule
