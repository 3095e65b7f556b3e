// One-read one-write RAM checker

module slk_ram_1r1w_checker #(
    parameter int unsigned ADDRESS_W = 7
) (
    input logic                 clk,
    input logic                 read_enable,
    input logic [ADDRESS_W-1:0] read_address,
    input logic                 write_enable,
    input logic [ADDRESS_W-1:0] write_address
);

  // Forbid a read of the word being written
  assert property (@(posedge clk)
      !(read_enable === 1'b1 && write_enable === 1'b1 && read_address == write_address))
  else $error("slk_ram_1r1w: read and write of address %0d in the same clock", read_address);

endmodule

bind slk_ram_1r1w slk_ram_1r1w_checker #(
    .ADDRESS_W(ADDRESS_W)
) u_checker (
    .clk(clk),
    .read_enable(read_enable),
    .read_address(read_address),
    .write_enable(write_enable),
    .write_address(write_address)
);
