// Finished acting batch from the tracker to the loop
interface slk_gain_update_if;
  import slk_gain_pkg::*;

  logic                      valid;
  logic [GAIN_CHANNEL_W-1:0] channel;
  slk_gain_imbalance_t       imbalance;

  modport source(output valid, channel, imbalance);
  modport sink(input valid, channel, imbalance);
endinterface
