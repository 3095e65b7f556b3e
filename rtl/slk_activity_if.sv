// Trigger activity per sample, for baseline gating and dead time
interface slk_activity_if;
  import slk_pkg::*;

  logic      valid;
  slk_tick_t tick;
  logic      busy;
  logic      armed;
  logic      holdoff;
  logic      active;

  modport source(output valid, tick, busy, armed, holdoff, active);
  modport sink(input valid, tick, busy, armed, holdoff, active);
endinterface
