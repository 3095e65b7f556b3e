// Host access to one histogram
interface slk_analyzer_host_if;
  import slk_analyzer_pkg::*;

  logic                   read_request;
  logic [BIN_INDEX_W-1:0] read_bin;
  logic                   read_valid;
  logic [BIN_VALUE_W-1:0] read_data;
  logic                   clear;
  logic                   saturated;
  logic                   idle;

  modport registers(output read_request, read_bin, clear, input read_valid, read_data, saturated, idle);
  modport histogram(input read_request, read_bin, clear, output read_valid, read_data, saturated, idle);
endinterface
