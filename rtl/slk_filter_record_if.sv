// Framed records from the input to the judge
interface slk_filter_record_if;
  import slk_filter_pkg::*;

  // One clock per record, in the clock after its arrival clock
  logic                       valid;
  logic [FILTER_RECORD_W-1:0] record;
  slk_filter_fields_t         fields;

  // ENABLE in the arrival clock, and no enabled record since ENABLE was last 0
  logic                       enable;
  logic                       fresh;

  modport source(output valid, record, fields, enable, fresh);
  modport sink(input valid, record, fields, enable, fresh);
endinterface
