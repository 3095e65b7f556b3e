// Gain engine settings from the registers
interface slk_gain_config_if;
  import slk_gain_pkg::*;

  // Engine and channel activity in this clock
  logic                                         enable;
  logic              [GAIN_CHANNELS-1:0]        tracking;

  // Settings as stored
  slk_gain_global_t                             global_settings;
  slk_gain_channel_t [GAIN_CHANNELS-1:0]        channel_settings;

  // Host code load, in the clock of the write's pready
  logic                                         code_write;
  logic              [GAIN_CHANNEL_W-1:0]       code_channel;
  logic              [CODE_W-1:0]               code_value;

  modport registers(
      output enable, tracking, global_settings, channel_settings, code_write, code_channel, code_value
  );
  modport input_unit(input enable, tracking, global_settings, channel_settings);
  modport tracker(input enable, tracking, global_settings, code_write, code_channel);
  modport loop(input tracking, global_settings, channel_settings, code_write, code_channel, code_value);
endinterface
