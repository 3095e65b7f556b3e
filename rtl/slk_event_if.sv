// Closed event, valid/ready
interface slk_event_if;
  import slk_pkg::*;

  logic       valid;
  logic       ready;
  slk_event_t payload;

  modport source(output valid, payload, input ready);
  modport sink(input valid, payload, output ready);
endinterface
