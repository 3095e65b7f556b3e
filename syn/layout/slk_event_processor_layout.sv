// Event processor layout harness

module slk_event_processor_layout
  import slk_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = NUM_CHANNELS_MAX
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  slk_time_t                          now,
    input  logic        [    NUM_CHANNELS-1:0] event_valid,
    output logic        [    NUM_CHANNELS-1:0] event_ready,
    input  slk_event_t  [    NUM_CHANNELS-1:0] event_payload,
    output logic                               record_valid,
    output slk_record_t                        record_payload,
    input  logic                               table_request,
    input  logic                               table_write,
    input  logic        [THRESHOLD_ADDR_W-1:0] table_address,
    input  logic        [                31:0] table_write_data,
    output logic        [                31:0] table_read_data,
    input  logic                               table_swap,
    input  logic        [      BIN_BASE_W-1:0] table_bin_base,
    output logic                               table_active_bank,
    output logic                               table_bank_valid,
    output logic                               busy
);

  slk_event_if events[NUM_CHANNELS] ();
  slk_record_if records ();
  slk_table_if thresholds ();

  // Flatten the event interfaces
  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_event
    assign events[channel].valid = event_valid[channel];
    assign events[channel].payload = event_payload[channel];
    assign event_ready[channel] = events[channel].ready;
  end

  // Flatten the record and table interfaces
  assign record_valid = records.valid;
  assign record_payload = records.payload;
  assign thresholds.request = table_request;
  assign thresholds.write = table_write;
  assign thresholds.address = table_address;
  assign thresholds.write_data = table_write_data;
  assign thresholds.swap = table_swap;
  assign thresholds.bin_base = table_bin_base;
  assign table_read_data = thresholds.read_data;
  assign table_active_bank = thresholds.active_bank;
  assign table_bank_valid = thresholds.bank_valid;

  slk_event_processor #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_event_processor (
      .clk       (clk),
      .rst_n     (rst_n),
      .now       (now),
      .events    (events),
      .records   (records),
      .thresholds(thresholds),
      .busy      (busy)
  );

endmodule
