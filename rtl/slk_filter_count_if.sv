// Counter increments and sticky status events to the registers
interface slk_filter_count_if;
  import slk_filter_pkg::*;

  // Input, in the clock after the record's second beat or the faulty beat
  logic                        record_in;
  logic                        frame_error;

  // Judge, with the verdict in the arrival clock + L_JUDGE
  logic                        dropped;
  logic                        crosstalk;
  logic                        vetoed;
  logic                        order_error;
  logic [FILTER_CHANNEL_W-1:0] channel;

  // Output, in the clock after the transfer of a record's second beat
  logic                        record_out;

  modport input_unit(output record_in, frame_error);
  modport judge(output dropped, crosstalk, vetoed, order_error, channel);
  modport output_unit(output record_out);
  modport registers(input record_in, frame_error, dropped, crosstalk, vetoed, order_error, channel, record_out);
endinterface
