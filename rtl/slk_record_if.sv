// Finished record, no back-pressure
interface slk_record_if;
  import slk_pkg::*;

  logic        valid;
  slk_record_t payload;

  modport source(output valid, payload);
  modport sink(input valid, payload);
endinterface
