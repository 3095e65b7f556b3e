// Threshold table, two banks

module slk_threshold_table
  import slk_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
           slk_table_if.table_side                        thresholds,
    input  logic                                          lookup,
    input  logic                   [THRESHOLD_ADDR_W-1:0] lookup_address,
    output logic                   [                31:0] lookup_data,
    output logic                                          active_bank,
    output logic                                          bank_valid
);

  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned HALVES = 2;
  localparam int unsigned NUM_MACROS = NUM_BANKS * HALVES;
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_ADDRESS_W = THRESHOLD_ADDR_W - 1;
  localparam int unsigned WORD_W = 32;

  // Bank state
  logic active_bank_q;
  logic bank_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_bank_q <= 1'b0;
      bank_valid_q  <= 1'b0;
    end else if (thresholds.swap) begin
      active_bank_q <= !active_bank_q;
      bank_valid_q  <= 1'b1;
    end
  end

  assign active_bank = active_bank_q;
  assign bank_valid = bank_valid_q;
  assign thresholds.active_bank = active_bank_q;
  assign thresholds.bank_valid = bank_valid_q;

  // Macro ports
  logic [NUM_MACROS-1:0]                      macro_enable;
  logic [NUM_MACROS-1:0]                      macro_write;
  logic [NUM_MACROS-1:0][MACRO_ADDRESS_W-1:0] macro_address;
  logic [NUM_MACROS-1:0][         WORD_W-1:0] macro_read_data;

  // Route the pipeline to the active bank and the host to the other. Each bank
  // is two macros split by address bit 8, and every macro has one user in any
  // clock, so single-port macros suffice.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int half = 0; half < HALVES; half++) begin
        if (active_bank_q == bank[0]) begin
          macro_enable[bank*HALVES+half]  = lookup && lookup_address[THRESHOLD_ADDR_W-1] == half[0];
          macro_write[bank*HALVES+half]   = 1'b0;
          macro_address[bank*HALVES+half] = lookup_address[MACRO_ADDRESS_W-1:0];
        end else begin
          macro_enable[bank*HALVES+half] = thresholds.request
              && thresholds.address[THRESHOLD_ADDR_W-1] == half[0];
          macro_write[bank*HALVES+half] = thresholds.write;
          macro_address[bank*HALVES+half] = thresholds.address[MACRO_ADDRESS_W-1:0];
        end
      end
    end
  end

  for (genvar macro = 0; macro < NUM_MACROS; macro++) begin : gen_macro
    slk_ram_sp #(
        .DEPTH(MACRO_DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk(clk),
        .enable(macro_enable[macro]),
        .write(macro_write[macro]),
        .address(macro_address[macro]),
        .write_data(thresholds.write_data),
        .read_data(macro_read_data[macro])
    );
  end

  // Remember which macro each read went to
  logic [$clog2(NUM_MACROS)-1:0] lookup_macro_q;
  logic [$clog2(NUM_MACROS)-1:0] host_macro_q;

  always_ff @(posedge clk) begin
    lookup_macro_q <= {active_bank_q, lookup_address[THRESHOLD_ADDR_W-1]};
    host_macro_q   <= {!active_bank_q, thresholds.address[THRESHOLD_ADDR_W-1]};
  end

  assign lookup_data = macro_read_data[lookup_macro_q];
  assign thresholds.read_data = macro_read_data[host_macro_q];

endmodule
