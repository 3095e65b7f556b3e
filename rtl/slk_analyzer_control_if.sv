// Control from the registers and strobes back to them
interface slk_analyzer_control_if;
  import slk_analyzer_pkg::*;

  // Control state
  logic                 enable;
  logic                 running;
  slk_analyzer_config_t config_active;

  // Input unit
  slk_input_strobe_t    input_strobe;
  logic                 warm;
  logic                 lost;
  logic                 input_busy;

  // Gate engine, one strobe per counted trigger handed to both histograms
  logic                 gate_done;
  slk_gate_result_t     gate_result;

  // Rossi engine
  logic                 rossi_pair;
  logic                 rossi_truncated;
  logic                 rossi_done;

  modport registers(
      output enable, running, config_active,
      input input_strobe, warm, lost, input_busy, gate_done, gate_result, rossi_pair, rossi_truncated,
      rossi_done
  );
  modport input_unit(
      input enable, running, config_active,
      output input_strobe, warm, lost, input_busy
  );
  modport history(input enable);
  modport gates(input enable, config_active, input_strobe, lost, output gate_done, gate_result);
  modport rossi(input enable, config_active, output rossi_pair, rossi_truncated, rossi_done);
endinterface
