// Accepted trigger, one clock strobe
interface slk_trigger_if;
  import slk_pkg::*;

  logic                   valid;
  slk_tick_t              onset;
  slk_tick_t              sample_tick;
  logic      [FRAC_W-1:0] fraction;
  logic      [BASE_W-1:0] baseline;
  logic                   settled;
  logic                   fault;

  modport source(output valid, onset, sample_tick, fraction, baseline, settled, fault);
  modport sink(input valid, onset, sample_tick, fraction, baseline, settled, fault);
endinterface
