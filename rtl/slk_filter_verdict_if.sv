// Judged records from the judge to the output
interface slk_filter_verdict_if;
  import slk_filter_pkg::*;

  // One clock per record, in its arrival clock + L_JUDGE
  logic                       valid;
  logic [FILTER_RECORD_W-1:0] record;
  logic                       drop;
  logic                       tag_crosstalk;
  logic                       tag_vetoed;

  modport judge(output valid, record, drop, tag_crosstalk, tag_vetoed);
  modport output_unit(input valid, record, drop, tag_crosstalk, tag_vetoed);
endinterface
