// History entry stream of one reader, valid/ready
interface slk_analyzer_read_if;
  import slk_analyzer_pkg::*;

  logic               valid;
  logic               ready;
  slk_history_entry_t entry;
  slk_history_ptr_t   index;

  modport history(output valid, entry, index, input ready);
  modport reader(input valid, entry, index, output ready);
endinterface
