// Conditioned samples, one per clock
interface slk_sample_if;
  import slk_pkg::*;

  logic                valid;
  logic [SAMPLE_W-1:0] sample;
  logic                bad;
  slk_tick_t           tick;
  logic                warmup;
  logic [BASE_W-1:0]   baseline;
  logic [BASE_W-1:0]   noise;
  logic                settled;
  logic                fault;
  logic                enabled;
  logic                arm_allowed;
  logic                applied;
  logic                restart;

  modport source(
      output valid, sample, bad, tick, warmup, baseline, noise, settled, fault,
      enabled, arm_allowed, applied, restart
  );
  modport sink(
      input valid, sample, bad, tick, warmup, baseline, noise, settled, fault,
      enabled, arm_allowed, applied, restart
  );
endinterface
