// Channel layout harness

module slk_channel_layout
  import slk_pkg::*;
#(
    localparam int unsigned TABLE_W = FRACTION_TABLE_DEPTH * FRAC_W
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic             [SAMPLE_W-1:0] adc_data,
    input  logic                            adc_valid,
    input  logic                            adc_over_range,
    input  logic             [ TABLE_W-1:0] fraction_table,
    input  slk_chan_cfg_t                   config_active,
    input  logic                            enable,
    input  logic                            run,
    input  logic                            apply_pending,
    input  logic                            applied,
    input  logic             [SAMPLE_W-1:0] stuck_clear_low,
    input  logic             [SAMPLE_W-1:0] stuck_clear_high,
    output logic                            idle,
    output slk_chan_strobe_t                strobe,
    output slk_chan_status_t                status,
    output logic                            event_valid,
    input  logic                            event_ready,
    output slk_event_t                      event_payload
);

  slk_channel_ctrl_if ctrl ();
  slk_event_if events ();

  // Flatten the control interface
  assign ctrl.config_active = config_active;
  assign ctrl.enable = enable;
  assign ctrl.run = run;
  assign ctrl.apply_pending = apply_pending;
  assign ctrl.applied = applied;
  assign ctrl.stuck_clear_low = stuck_clear_low;
  assign ctrl.stuck_clear_high = stuck_clear_high;
  assign idle = ctrl.idle;
  assign strobe = ctrl.strobe;
  assign status = ctrl.status;

  // Flatten the event interface
  assign event_valid = events.valid;
  assign event_payload = events.payload;
  assign events.ready = event_ready;

  slk_channel u_channel (
      .clk           (clk),
      .rst_n         (rst_n),
      .adc_data      (adc_data),
      .adc_valid     (adc_valid),
      .adc_over_range(adc_over_range),
      .fraction_table(fraction_table),
      .ctrl          (ctrl),
      .events        (events)
  );

endmodule
