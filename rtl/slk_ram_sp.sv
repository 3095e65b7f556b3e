// Single-port RAM wrapper

// Read data is valid only in the clock after a read (enable high, write low)
// and is undefined after a write or an idle clock.
module slk_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDRESS_W = $clog2(DEPTH)
) (
    input  logic                 clk,
    input  logic                 enable,
    input  logic                 write,
    input  logic [ADDRESS_W-1:0] address,
    input  logic [    WIDTH-1:0] write_data,
    output logic [    WIDTH-1:0] read_data
);

  localparam int unsigned SMALL_DEPTH = 256;
  localparam int unsigned SMALL_WIDTH = 32;
  localparam int unsigned LARGE_DEPTH = 2048;
  localparam int unsigned LARGE_WIDTH = 39;

  // Refuse sizes no macro can hold
  if (DEPTH < 2 || !((WIDTH == SMALL_WIDTH && DEPTH <= SMALL_DEPTH)
      || (WIDTH == LARGE_WIDTH && DEPTH <= LARGE_DEPTH))) begin : gen_bad_size
    $fatal(1, "slk_ram_sp: DEPTH must be 2 to 256 with WIDTH 32, or 2 to 2048 with WIDTH 39");
  end

`ifdef SLK_BEHAVIORAL_RAM

  logic [WIDTH-1:0] memory[DEPTH];

  always_ff @(posedge clk) begin
    if (enable && write) begin
      memory[address] <= write_data;
    end
    if (enable && !write) begin
      read_data <= memory[address];
    end
  end

`else

  if (WIDTH == SMALL_WIDTH) begin : gen_256x32
    localparam int unsigned MACRO_ADDRESS_W = 8;

    logic [MACRO_ADDRESS_W-1:0] macro_address;

    // Pad the address to the macro width
    always_comb begin
      macro_address = '0;
      macro_address[ADDRESS_W-1:0] = address;
    end

    fakeram7_256x32 u_macro (
        .clk(clk),
        .ce_in(enable),
        .we_in(write),
        .addr_in(macro_address),
        .wd_in(write_data),
        .rd_out(read_data)
    );
  end else begin : gen_2048x39
    localparam int unsigned MACRO_ADDRESS_W = 11;

    logic [MACRO_ADDRESS_W-1:0] macro_address;

    // Pad the address to the macro width
    always_comb begin
      macro_address = '0;
      macro_address[ADDRESS_W-1:0] = address;
    end

    fakeram7_2048x39 u_macro (
        .clk(clk),
        .ce_in(enable),
        .we_in(write),
        .addr_in(macro_address),
        .wd_in(write_data),
        .rd_out(read_data)
    );
  end

`endif

endmodule
