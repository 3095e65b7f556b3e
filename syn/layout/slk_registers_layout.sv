// Register file layout harness

module slk_registers_layout
  import slk_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = NUM_CHANNELS_MAX,
    localparam int unsigned TABLE_W = FRACTION_TABLE_DEPTH * FRAC_W
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         psel,
    input  logic                                         penable,
    input  logic                                         pwrite,
    input  logic             [                     15:0] paddr,
    input  logic             [                     31:0] pwdata,
    input  logic             [                      3:0] pstrb,
    input  logic             [                      2:0] pprot,
    output logic             [                     31:0] prdata,
    output logic                                         pready,
    output logic                                         pslverr,
    output slk_chan_cfg_t    [         NUM_CHANNELS-1:0] config_active,
    output logic             [         NUM_CHANNELS-1:0] enable,
    output logic             [         NUM_CHANNELS-1:0] channel_run,
    output logic             [         NUM_CHANNELS-1:0] apply_pending,
    output logic             [         NUM_CHANNELS-1:0] applied,
    output logic             [NUM_CHANNELS*SAMPLE_W-1:0] stuck_clear_low,
    output logic             [NUM_CHANNELS*SAMPLE_W-1:0] stuck_clear_high,
    input  logic             [         NUM_CHANNELS-1:0] channel_idle,
    input  slk_chan_strobe_t [         NUM_CHANNELS-1:0] channel_strobe,
    input  slk_chan_status_t [         NUM_CHANNELS-1:0] channel_status,
    output logic                                         table_request,
    output logic                                         table_write,
    output logic             [     THRESHOLD_ADDR_W-1:0] table_address,
    output logic             [                     31:0] table_write_data,
    input  logic             [                     31:0] table_read_data,
    output logic                                         table_swap,
    output logic             [           BIN_BASE_W-1:0] table_bin_base,
    input  logic                                         table_active_bank,
    input  logic                                         table_bank_valid,
    output logic             [              TABLE_W-1:0] fraction_table,
    output logic                                         sync_arm,
    output logic             [                 TS_W-1:0] sync_value,
    input  slk_time_t                                    now,
    input  logic                                         sync_armed,
    input  logic                                         sync_loaded,
    input  logic                                         sync_missed,
    input  logic                                         idle,
    output logic                                         run,
    input  logic                                         drop_valid,
    input  logic             [            CHANNEL_W-1:0] drop_channel,
    input  logic                                         sent_valid,
    input  logic             [            CHANNEL_W-1:0] sent_channel,
    input  slk_class_e                                   sent_class,
    input  logic                                         sent_pileup
);

  slk_channel_ctrl_if ctrl[NUM_CHANNELS] ();
  slk_table_if threshold_table ();

  // Flatten the channel control interfaces
  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_ctrl
    assign config_active[channel] = ctrl[channel].config_active;
    assign enable[channel] = ctrl[channel].enable;
    assign channel_run[channel] = ctrl[channel].run;
    assign apply_pending[channel] = ctrl[channel].apply_pending;
    assign applied[channel] = ctrl[channel].applied;
    assign stuck_clear_low[channel*SAMPLE_W+:SAMPLE_W] = ctrl[channel].stuck_clear_low;
    assign stuck_clear_high[channel*SAMPLE_W+:SAMPLE_W] = ctrl[channel].stuck_clear_high;
    assign ctrl[channel].idle = channel_idle[channel];
    assign ctrl[channel].strobe = channel_strobe[channel];
    assign ctrl[channel].status = channel_status[channel];
  end

  // Flatten the table interface
  assign table_request = threshold_table.request;
  assign table_write = threshold_table.write;
  assign table_address = threshold_table.address;
  assign table_write_data = threshold_table.write_data;
  assign table_swap = threshold_table.swap;
  assign table_bin_base = threshold_table.bin_base;
  assign threshold_table.read_data = table_read_data;
  assign threshold_table.active_bank = table_active_bank;
  assign threshold_table.bank_valid = table_bank_valid;

  slk_registers #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_registers (
      .clk            (clk),
      .rst_n          (rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .ctrl           (ctrl),
      .threshold_table(threshold_table),
      .fraction_table (fraction_table),
      .sync_arm       (sync_arm),
      .sync_value     (sync_value),
      .now            (now),
      .sync_armed     (sync_armed),
      .sync_loaded    (sync_loaded),
      .sync_missed    (sync_missed),
      .idle           (idle),
      .run            (run),
      .drop_valid     (drop_valid),
      .drop_channel   (drop_channel),
      .sent_valid     (sent_valid),
      .sent_channel   (sent_channel),
      .sent_class     (sent_class),
      .sent_pileup    (sent_pileup)
  );

endmodule
