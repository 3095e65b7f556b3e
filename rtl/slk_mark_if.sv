// Pile-up mark, one clock strobe
interface slk_mark_if;
  import slk_pkg::*;

  logic      valid;
  slk_tick_t onset;

  modport source(output valid, onset);
  modport sink(input valid, onset);
endinterface
