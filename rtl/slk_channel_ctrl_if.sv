// Control and status between the registers and one channel
interface slk_channel_ctrl_if;
  import slk_pkg::*;

  slk_chan_cfg_t    config_active;
  logic             enable;
  logic             run;
  logic             apply_pending;
  logic             applied;
  logic             idle;
  slk_chan_strobe_t strobe;
  slk_chan_status_t status;

  modport registers(output config_active, enable, run, apply_pending, applied, input idle, strobe, status);
  modport channel(input config_active, enable, run, apply_pending, applied, output idle, strobe, status);
endinterface
