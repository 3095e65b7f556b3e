// Host port of the inactive threshold bank and bank control
interface slk_table_if;
  import slk_pkg::*;

  logic                        request;
  logic                        write;
  logic [THRESHOLD_ADDR_W-1:0] address;
  logic [31:0]                 write_data;
  logic [31:0]                 read_data;
  logic                        swap;
  logic [BIN_BASE_W-1:0]       bin_base;
  logic                        active_bank;
  logic                        bank_valid;

  modport host(output request, write, address, write_data, swap, bin_base,
               input read_data, active_bank, bank_valid);
  modport table_side(input request, write, address, write_data, swap, bin_base,
                     output read_data, active_bank, bank_valid);
endinterface
