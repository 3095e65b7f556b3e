// Simulation model of the 2048x39 single-port RAM macro

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  localparam int unsigned DEPTH = 2048;

  // Contents start unknown, never initialized
  logic [38:0] memory[DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in === 1'b0) begin
      rd_out <= 'x;
    end else if (ce_in !== 1'b1 || $isunknown(we_in) || $isunknown(addr_in)) begin
      // Lose every word on an unknown access, as the real macro could
      for (int index = 0; index < DEPTH; index++) begin
        memory[index] <= 'x;
      end
      rd_out <= 'x;
    end else if (we_in) begin
      memory[addr_in] <= wd_in;
      rd_out <= 'x;
    end else begin
      rd_out <= memory[addr_in];
    end
  end

endmodule
