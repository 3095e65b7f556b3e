// Control and status between the registers and one channel
interface slk_channel_ctrl_if;
  import slk_pkg::*;

  slk_chan_cfg_t    config_active;
  logic             enable;
  logic             run;
  logic             apply_pending;
  logic             applied;
  logic             idle;
  logic [SAMPLE_W-1:0] stuck_clear_low;
  logic [SAMPLE_W-1:0] stuck_clear_high;
  slk_chan_strobe_t strobe;
  slk_chan_status_t status;

  modport registers(
      output config_active, enable, run, apply_pending, applied, stuck_clear_low, stuck_clear_high,
      input idle, strobe, status
  );
  modport channel(
      input config_active, enable, run, apply_pending, applied, stuck_clear_low, stuck_clear_high,
      output idle, strobe, status
  );
endinterface
