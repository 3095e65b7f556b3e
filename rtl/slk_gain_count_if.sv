// Counter increments and sticky status events to the registers
interface slk_gain_count_if;
  import slk_gain_pkg::*;

  // Input unit
  logic                            record;
  logic                            selected;
  logic                            frame_error;

  // Tracker
  logic                            settle_skip;
  logic                            out_of_window;
  logic                            windowed;
  logic                            batch;
  logic                            lost_peak;
  logic [TIMEOUTS_INCREMENT_W-1:0] timeouts;

  // Loop
  logic                            update;
  logic                            limit;

  modport input_unit(output record, selected, frame_error);
  modport tracker(output settle_skip, out_of_window, windowed, batch, lost_peak, timeouts);
  modport loop(output update, limit);
  modport registers(
      input record, selected, frame_error, settle_skip, out_of_window, windowed, batch, lost_peak,
      timeouts, update, limit
  );
endinterface
