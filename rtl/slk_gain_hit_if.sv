// Selected record from the input to the tracker
interface slk_gain_hit_if;
  import slk_gain_pkg::*;

  logic                      valid;
  logic [GAIN_CHANNEL_W-1:0] channel;
  slk_gain_side_e            side;

  modport source(output valid, channel, side);
  modport sink(input valid, channel, side);
endinterface
