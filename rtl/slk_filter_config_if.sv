// Filter settings from the registers
interface slk_filter_config_if;
  import slk_filter_pkg::*;

  // ENABLE in this clock
  logic                                         enable;

  // Settings as stored
  slk_filter_settings_t                         rules;
  logic                 [FILTER_CHANNELS-1:0]   neighbors[FILTER_CHANNELS];

  modport registers(output enable, rules, neighbors);
  modport input_unit(input enable);
  modport judge(input rules, neighbors);
endinterface
