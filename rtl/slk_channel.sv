// One input channel

module slk_channel
  import slk_pkg::*;
#(
    localparam int unsigned TABLE_W = FRACTION_TABLE_DEPTH * FRAC_W
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                       [SAMPLE_W-1:0] adc_data,
    input logic                                      adc_valid,
    input logic                                      adc_over_range,
    input logic                       [ TABLE_W-1:0] fraction_table,
          slk_channel_ctrl_if.channel                ctrl,
          slk_event_if.source                        events
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_DEPTH = DL_DEPTH / BANKS;
  localparam int unsigned BANK_ADDRESS_W = DL_ADDR_W - 1;
  localparam int unsigned APPLY_WAIT = 7;
  localparam int unsigned APPLY_WAIT_W = $clog2(APPLY_WAIT + 1);

  slk_sample_if samples ();
  slk_activity_if activity ();
  slk_trigger_if triggers ();
  slk_mark_if marks ();

  slk_chan_cfg_t                                           config_active;
  logic             [       BANKS-1:0]                     ram_enable;
  logic             [       BANKS-1:0]                     ram_write;
  logic             [       BANKS-1:0][BANK_ADDRESS_W-1:0] ram_address;
  logic             [       BANKS-1:0][     DL_WORD_W-1:0] ram_write_data;
  logic             [       BANKS-1:0][     DL_WORD_W-1:0] ram_read_data;
  logic                                                    queue_full;
  logic                                                    integrator_empty;
  logic                                                    quiet;
  slk_chan_strobe_t                                        strobe;
  slk_chan_status_t                                        status;
  logic                                                    started_q;
  logic                                                    applied;
  logic             [APPLY_WAIT_W-1:0]                     pending_clocks_q;

  assign config_active = ctrl.config_active;

  // Treat the reset values as applied to sample 0, so every unit loads its copy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  assign applied = ctrl.applied || !started_q;

  // Input conditioner
  slk_conditioner u_conditioner (
      .clk(clk),
      .rst_n(rst_n),
      .adc_data(adc_data),
      .adc_valid(adc_valid),
      .adc_over_range(adc_over_range),
      .enable(ctrl.enable),
      .run(ctrl.run),
      .apply_pending(ctrl.apply_pending),
      .applied(applied),
      .drained(quiet),
      .polarity(config_active.polarity),
      .baseline_shift(config_active.baseline_shift),
      .baseline_window(config_active.baseline_window),
      .excursion_time(config_active.excursion_time),
      .stuck_clear_low(ctrl.stuck_clear_low),
      .stuck_clear_high(ctrl.stuck_clear_high),
      .activity(activity),
      .samples(samples),
      .baseline(status.baseline),
      .noise(status.noise),
      .stuck_low(status.stuck_low),
      .stuck_high(status.stuck_high),
      .excursion(status.excursion),
      .warmup(status.warmup),
      .settled(status.settled),
      .over_range(strobe.over_range),
      .missing(strobe.missing)
  );

  // Trigger and timing
  slk_trigger u_trigger (
      .clk(clk),
      .rst_n(rst_n),
      .samples(samples),
      .threshold(config_active.threshold),
      .rise(config_active.rise),
      .cfd_delay(config_active.cfd_delay),
      .cfd_fraction(config_active.cfd_fraction),
      .min_width(config_active.min_width),
      .holdoff(config_active.holdoff),
      .pre(config_active.pre),
      .short_len(config_active.short_len),
      .long_len(config_active.long_len),
      .fraction_table(fraction_table),
      .queue_full(queue_full),
      .activity(activity),
      .triggers(triggers),
      .trigger_strobe(strobe.trigger),
      .rejected_strobe(strobe.rejected),
      .enabled_strobe(strobe.enabled),
      .dead_strobe(strobe.dead)
  );

  // Pile-up detector
  slk_pileup u_pileup (
      .clk(clk),
      .rst_n(rst_n),
      .samples(samples),
      .pu_smooth(config_active.pu_smooth),
      .pu_k(config_active.pu_k),
      .marks(marks)
  );

  // Gate integrator and its delay line
  slk_integrator u_integrator (
      .clk(clk),
      .rst_n(rst_n),
      .pre(config_active.pre),
      .short_len(config_active.short_len),
      .tail_start(config_active.tail_start),
      .long_len(config_active.long_len),
      .tail_window(config_active.tail_window),
      .samples(samples),
      .trigger(triggers),
      .mark(marks),
      .ram_enable(ram_enable),
      .ram_write(ram_write),
      .ram_address(ram_address),
      .ram_write_data(ram_write_data),
      .ram_read_data(ram_read_data),
      .events(events),
      .lost(strobe.lost),
      .queue_full(queue_full),
      .empty(integrator_empty)
  );

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_delay_line
    slk_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(DL_WORD_W)
    ) u_ram (
        .clk(clk),
        .enable(ram_enable[bank]),
        .write(ram_write[bank]),
        .address(ram_address[bank]),
        .write_data(ram_write_data[bank]),
        .read_data(ram_read_data[bank])
    );
  end

  // Count the clocks an apply has waited, so earlier samples leave the arming step
  always_ff @(posedge clk) begin
    if (!rst_n || !ctrl.apply_pending) begin
      pending_clocks_q <= '0;
    end else if (pending_clocks_q != APPLY_WAIT_W'(APPLY_WAIT)) begin
      pending_clocks_q <= pending_clocks_q + APPLY_WAIT_W'(1);
    end
  end

  // Idle for apply and status
  assign quiet = !activity.active && integrator_empty;
  assign status.idle = quiet;
  assign ctrl.idle = ctrl.apply_pending && (pending_clocks_q == APPLY_WAIT_W'(APPLY_WAIT)) && quiet;
  assign ctrl.status = status;
  assign ctrl.strobe = strobe;

endmodule
