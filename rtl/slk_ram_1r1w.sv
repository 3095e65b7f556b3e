// One-read one-write RAM wrapper

// Read data is valid only in the clock after a read. A read of the address
// being written in the same clock is undefined for the macro, so the user
// must avoid it; the bound checker asserts this.
module slk_ram_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 256,
    localparam int unsigned ADDRESS_W = $clog2(DEPTH)
) (
    input  logic                 clk,
    input  logic                 read_enable,
    input  logic [ADDRESS_W-1:0] read_address,
    output logic [    WIDTH-1:0] read_data,
    input  logic                 write_enable,
    input  logic [ADDRESS_W-1:0] write_address,
    input  logic [    WIDTH-1:0] write_data
);

  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_COUNT = WIDTH / MACRO_WIDTH;

  // Refuse sizes the macros cannot hold
  if (DEPTH < 2 || DEPTH > MACRO_DEPTH || WIDTH < MACRO_WIDTH
      || MACRO_COUNT * MACRO_WIDTH != WIDTH) begin : gen_bad_size
    $fatal(1, "slk_ram_1r1w: DEPTH must be 2 to 128 and WIDTH a multiple of 64");
  end

`ifdef SLK_BEHAVIORAL_RAM

  logic [WIDTH-1:0] memory[DEPTH];

  always_ff @(posedge clk) begin
    if (write_enable) begin
      memory[write_address] <= write_data;
    end
    if (read_enable) begin
      read_data <= memory[read_address];
    end
  end

`else

  localparam int unsigned MACRO_ADDRESS_W = 7;

  logic [MACRO_ADDRESS_W-1:0] macro_read_address;
  logic [MACRO_ADDRESS_W-1:0] macro_write_address;

  // Pad the addresses to the macro width
  always_comb begin
    macro_read_address = '0;
    macro_read_address[ADDRESS_W-1:0] = read_address;
    macro_write_address = '0;
    macro_write_address[ADDRESS_W-1:0] = write_address;
  end

  // Place the macros side by side
  for (genvar slice = 0; slice < MACRO_COUNT; slice++) begin : gen_slice
    fakeregfile_128x64 u_macro (
        .rclk(clk),
        .ren_in(read_enable),
        .raddr_in(macro_read_address),
        .rdata_out(read_data[slice*MACRO_WIDTH+:MACRO_WIDTH]),
        .wclk(clk),
        .wen_in(write_enable),
        .waddr_in(macro_write_address),
        .wdata_in(write_data[slice*MACRO_WIDTH+:MACRO_WIDTH]),
        .wmask_in({MACRO_WIDTH{1'b1}})
    );
  end

`endif

endmodule
