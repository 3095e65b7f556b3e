// Histogram bin increment, valid/ready
interface slk_analyzer_increment_if;
  import slk_analyzer_pkg::*;

  logic                   valid;
  logic                   ready;
  logic [BIN_INDEX_W-1:0] bin;

  modport source(output valid, bin, input ready);
  modport sink(input valid, bin, output ready);
endinterface
