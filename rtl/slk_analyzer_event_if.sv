// Event from the input to the history
interface slk_analyzer_event_if;
  import slk_analyzer_pkg::*;

  logic               valid;
  slk_history_entry_t entry;
  logic               full;

  modport source(output valid, entry, input full);
  modport sink(input valid, entry, output full);
endinterface
