// Occupancy of the units for the write rules and IDLE
interface slk_filter_status_if;

  // Input: a first beat is held
  logic holding;

  // Judge: an enabled record is in the judge; any record is in the judge
  logic busy;
  logic judge_empty;

  // Output: no record in the FIFO and no beat on the master port
  logic output_empty;

  modport input_unit(output holding);
  modport judge(output busy, judge_empty);
  modport output_unit(output output_empty);
  modport registers(input holding, busy, judge_empty, output_empty);
endinterface
