// Salakot-PSD top level

module slk_top
  import slk_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = NUM_CHANNELS_MAX
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [NUM_CHANNELS*SAMPLE_W-1:0] adc_data,
    input  logic [         NUM_CHANNELS-1:0] adc_valid,
    input  logic [         NUM_CHANNELS-1:0] adc_over_range,
    input  logic                             sync_in,
    input  logic                             psel,
    input  logic                             penable,
    input  logic                             pwrite,
    input  logic [                     15:0] paddr,
    input  logic [                     31:0] pwdata,
    input  logic [                      3:0] pstrb,
    input  logic [                      2:0] pprot,
    output logic [                     31:0] prdata,
    output logic                             pready,
    output logic                             pslverr,
    output logic                             m_axis_tvalid,
    input  logic                             m_axis_tready,
    output logic [               BEAT_W-1:0] m_axis_tdata,
    output logic                             m_axis_tlast
);

  localparam int unsigned TABLE_W = FRACTION_TABLE_DEPTH * FRAC_W;

  // Unit interfaces
  slk_channel_ctrl_if channel_ctrl[NUM_CHANNELS] ();
  slk_event_if channel_events[NUM_CHANNELS] ();
  slk_record_if records ();
  slk_table_if threshold_table ();

  slk_time_t                     now;
  logic       [     TABLE_W-1:0] fraction_table;
  logic                          run;
  logic                          sync_arm;
  logic       [        TS_W-1:0] sync_value;
  logic                          sync_armed;
  logic                          sync_loaded;
  logic                          sync_missed;
  logic                          processor_busy;
  logic                          merger_empty;
  logic                          drop_valid;
  logic       [   CHANNEL_W-1:0] drop_channel;
  logic                          sent_valid;
  logic       [   CHANNEL_W-1:0] sent_channel;
  slk_class_e                    sent_class;
  logic                          sent_pileup;
  logic       [NUM_CHANNELS-1:0] channel_idle;
  logic                          block_idle;
  logic                          run_previous_q;

  // Time base
  slk_timebase u_timebase (
      .clk        (clk),
      .rst_n      (rst_n),
      .sync_in    (sync_in),
      .sync_arm   (sync_arm),
      .sync_value (sync_value),
      .run        (run),
      .idle       (block_idle),
      .now        (now),
      .sync_armed (sync_armed),
      .sync_loaded(sync_loaded),
      .sync_missed(sync_missed)
  );

  // Registers and counters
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
      .ctrl           (channel_ctrl),
      .threshold_table(threshold_table),
      .fraction_table (fraction_table),
      .sync_arm       (sync_arm),
      .sync_value     (sync_value),
      .now            (now),
      .sync_armed     (sync_armed),
      .sync_loaded    (sync_loaded),
      .sync_missed    (sync_missed),
      .idle           (block_idle),
      .run            (run),
      .drop_valid     (drop_valid),
      .drop_channel   (drop_channel),
      .sent_valid     (sent_valid),
      .sent_channel   (sent_channel),
      .sent_class     (sent_class),
      .sent_pileup    (sent_pileup)
  );

  // Channel pipelines
  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_channel
    slk_channel u_channel (
        .clk           (clk),
        .rst_n         (rst_n),
        .adc_data      (adc_data[channel*SAMPLE_W+:SAMPLE_W]),
        .adc_valid     (adc_valid[channel]),
        .adc_over_range(adc_over_range[channel]),
        .fraction_table(fraction_table),
        .ctrl          (channel_ctrl[channel]),
        .events        (channel_events[channel])
    );

    assign channel_idle[channel] = channel_ctrl[channel].status.idle;
  end

  // Nothing in flight anywhere. In the clock after RUN falls, the conditioner's input register
  // can still hold a sample that may start an arm, and the channel does not yet see it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_previous_q <= 1'b0;
    end else begin
      run_previous_q <= run;
    end
  end

  assign block_idle = (&channel_idle) && !processor_busy && merger_empty && !run_previous_q;

  // Shared event processor
  slk_event_processor #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_event_processor (
      .clk       (clk),
      .rst_n     (rst_n),
      .now       (now),
      .events    (channel_events),
      .records   (records),
      .thresholds(threshold_table),
      .busy      (processor_busy)
  );

  // Time-ordered output
  slk_merger #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_merger (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .record_in    (records),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .drop_valid   (drop_valid),
      .drop_channel (drop_channel),
      .sent_valid   (sent_valid),
      .sent_channel (sent_channel),
      .sent_class   (sent_class),
      .sent_pileup  (sent_pileup),
      .empty        (merger_empty)
  );

endmodule
