// Filter settings from the registers
interface slk_filter_config_if;
  import slk_filter_pkg::*;

  // ENABLE in this clock
  logic                                         enable;

  // Settings as stored
  slk_filter_settings_t                         settings;
  logic                 [FILTER_CHANNELS-1:0]   neighbors[FILTER_CHANNELS];

  modport registers(output enable, settings, neighbors);
  modport input_unit(input enable);
  modport judge(input settings, neighbors);
endinterface
