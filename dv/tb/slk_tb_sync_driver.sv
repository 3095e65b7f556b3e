// Sync pulse driver

module slk_tb_sync_driver #(
    parameter int unsigned PULSE_CLOCKS = 8
) (
    input  logic clk,
    input  logic start,
    output logic sync_in
);

  int unsigned clocks_left;

  initial clocks_left = 0;

  // High in the start clock and the clocks after it
  assign sync_in = start || clocks_left != 0;

  always @(posedge clk) begin
    if (start) clocks_left <= PULSE_CLOCKS - 1;
    else if (clocks_left != 0) clocks_left <= clocks_left - 1;
  end

endmodule
