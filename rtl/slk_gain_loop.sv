// Gain loop

module slk_gain_loop
  import slk_gain_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = GAIN_CHANNELS
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
           slk_gain_config_if.loop                            settings,
           slk_gain_update_if.sink                            update,
           slk_gain_count_if.loop                             count,
           slk_gain_status_if.loop                            status,
    output logic                   [GAIN_CHANNELS*CODE_W-1:0] gain_code,
    output logic                   [       GAIN_CHANNELS-1:0] gain_strobe
);

  // A batch holds at most 2^BATCH_LOG2_MAX records, so |e| fits one bit less
  // than the signed imbalance.
  localparam int unsigned MAGNITUDE_W = IMBALANCE_W - 1;
  localparam int unsigned SUM_W = ACC_W + 2;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned PARTIAL_W = BYTE_W + LOOP_GAIN_W;
  localparam slk_gain_acc_t ACC_RESET = {CODE_RESET, CODE_FRAC_W'(0)};

  if (PRODUCT_W != MAGNITUDE_W + LOOP_GAIN_W || PRODUCT_W != MAX_STEP_W
      || MAGNITUDE_W != 2 * BYTE_W) begin : gen_bad_widths
    $fatal(1, "slk_gain_loop: step widths do not match the product");
  end

  typedef logic [GAIN_CHANNEL_W-1:0] channel_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  slk_gain_acc_t [GAIN_CHANNELS-1:0] accumulator_q;

  // Take the magnitude and sign of the imbalance, in clock t_b + L_TRACK
  logic                              valid_q1;
  channel_t                          channel_q1;
  logic                              negative_q1;
  logic          [  MAGNITUDE_W-1:0] magnitude_q1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
    end else begin
      valid_q1 <= update.valid && settings.tracking[update.channel]
          && 32'(update.channel) < NUM_CHANNELS;
    end
  end

  always_ff @(posedge clk) begin
    channel_q1 <= update.channel;
    negative_q1 <= update.imbalance < 0;
    magnitude_q1 <= update.imbalance < 0 ? MAGNITUDE_W'(-update.imbalance)
        : MAGNITUDE_W'(update.imbalance);
  end

  // Copy the loop gain next to the multiplier
  // The setting changes only while the engine is disabled, which cancels every
  // update, so the copy one clock behind always holds the value in force.
  logic     [LOOP_GAIN_W-1:0] loop_gain_q;

  always_ff @(posedge clk) begin
    loop_gain_q <= settings.global_settings.loop_gain;
  end

  // Multiply each byte of the magnitude by the loop gain
  logic                     valid_q2;
  channel_t                 channel_q2;
  logic                     negative_q2;
  logic     [PARTIAL_W-1:0] low_product_q2;
  logic     [PARTIAL_W-1:0] high_product_q2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q2 <= 1'b0;
    end else begin
      valid_q2 <= valid_q1 && settings.tracking[channel_q1];
    end
  end

  always_ff @(posedge clk) begin
    channel_q2 <= channel_q1;
    negative_q2 <= negative_q1;
    low_product_q2 <= PARTIAL_W'(magnitude_q1[BYTE_W-1:0]) * PARTIAL_W'(loop_gain_q);
    high_product_q2 <= PARTIAL_W'(magnitude_q1[MAGNITUDE_W-1:BYTE_W]) * PARTIAL_W'(loop_gain_q);
  end

  // Add the partial products and shift toward zero
  logic     [PRODUCT_W-1:0] product;
  logic                     valid_q3;
  channel_t                 channel_q3;
  logic                     negative_q3;
  logic     [PRODUCT_W-1:0] shifted_q3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q3 <= 1'b0;
    end else begin
      valid_q3 <= valid_q2 && settings.tracking[channel_q2];
    end
  end

  always_comb begin
    product = {high_product_q2, BYTE_W'(0)} + PRODUCT_W'(low_product_q2);
  end

  always_ff @(posedge clk) begin
    channel_q3  <= channel_q2;
    negative_q3 <= negative_q2;
    shifted_q3  <= product >> settings.global_settings.loop_shift;
  end

  // Limit the step, pick the code limit it moves toward and read the accumulator
  // The read needs no bypass, because updates of one channel are at least 32
  // clocks apart and a host write of the channel cancels its update.
  logic                           valid_q4;
  channel_t                       channel_q4;
  logic                           raise_q4;
  logic          [MAX_STEP_W-1:0] step_q4;
  slk_gain_acc_t                  limit_q4;
  slk_gain_acc_t                  accumulator_q4;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q4 <= 1'b0;
    end else begin
      valid_q4 <= valid_q3 && settings.tracking[channel_q3];
    end
  end

  always_ff @(posedge clk) begin
    channel_q4 <= channel_q3;
    accumulator_q4 <= accumulator_q[channel_q3];
    raise_q4 <= negative_q3 ^ settings.global_settings.polarity;
    step_q4 <= shifted_q3 < settings.global_settings.max_step ? shifted_q3
        : settings.global_settings.max_step;
    if (negative_q3 ^ settings.global_settings.polarity) begin
      limit_q4 <= {settings.channel_settings[channel_q3].code_max, CODE_FRAC_W'(0)};
    end else begin
      limit_q4 <= {settings.channel_settings[channel_q3].code_min, CODE_FRAC_W'(0)};
    end
  end

  // Add the step to the accumulator and widen the limit to hold it
  logic                       valid_q5;
  channel_t                   channel_q5;
  logic                       raise_q5;
  logic          [CODE_W-1:0] old_code_q5;
  sum_t                       sum_q5;
  slk_gain_acc_t              bound_q5;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q5 <= 1'b0;
    end else begin
      valid_q5 <= valid_q4 && settings.tracking[channel_q4];
    end
  end

  always_ff @(posedge clk) begin
    channel_q5 <= channel_q4;
    raise_q5 <= raise_q4;
    old_code_q5 <= accumulator_q4[ACC_W-1:CODE_FRAC_W];
    if (raise_q4) begin
      sum_q5   <= $signed({2'b00, accumulator_q4}) + $signed(SUM_W'(step_q4));
      bound_q5 <= limit_q4 > accumulator_q4 ? limit_q4 : accumulator_q4;
    end else begin
      sum_q5   <= $signed({2'b00, accumulator_q4}) - $signed(SUM_W'(step_q4));
      bound_q5 <= limit_q4 < accumulator_q4 ? limit_q4 : accumulator_q4;
    end
  end

  // Clamp
  logic                       clamp;
  logic                       valid_q6;
  channel_t                   channel_q6;
  logic                       clamped_q6;
  logic          [CODE_W-1:0] old_code_q6;
  slk_gain_acc_t              new_q6;

  always_comb begin
    if (raise_q5) begin
      clamp = sum_q5 > $signed({2'b00, bound_q5});
    end else begin
      clamp = sum_q5 < $signed({2'b00, bound_q5});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q6 <= 1'b0;
    end else begin
      valid_q6 <= valid_q5 && settings.tracking[channel_q5];
    end
  end

  always_ff @(posedge clk) begin
    channel_q6 <= channel_q5;
    clamped_q6 <= clamp;
    old_code_q6 <= old_code_q5;
    new_q6 <= clamp ? bound_q5 : ACC_W'(sum_q5);
  end

  // Check tracking once more and decide the write, in clock t_b + L_UPDATE - 1
  logic                     loop_write;
  logic                     code_changed;
  logic [GAIN_CHANNELS-1:0] loop_write_channel;
  logic [GAIN_CHANNELS-1:0] host_write_channel;

  always_comb begin
    loop_write   = valid_q6 && settings.tracking[channel_q6];
    code_changed = new_q6[ACC_W-1:CODE_FRAC_W] != old_code_q6;
    count.update = loop_write && code_changed;
    count.limit  = loop_write && clamped_q6;
    for (int channel = 0; channel < GAIN_CHANNELS; channel++) begin
      loop_write_channel[channel] = loop_write && 32'(channel_q6) == channel
          && channel < NUM_CHANNELS;
      host_write_channel[channel] = settings.code_write && 32'(settings.code_channel) == channel
          && channel < NUM_CHANNELS;
    end
  end

  // Write the accumulators, limit flags and strobes
  logic [GAIN_CHANNELS-1:0] at_limit_q;
  logic [GAIN_CHANNELS-1:0] strobe_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accumulator_q <= {GAIN_CHANNELS{ACC_RESET}};
      at_limit_q <= '0;
      strobe_q <= '1;
    end else begin
      for (int channel = 0; channel < GAIN_CHANNELS; channel++) begin
        if (host_write_channel[channel]) begin
          accumulator_q[channel] <= {settings.code_value, CODE_FRAC_W'(0)};
          at_limit_q[channel] <= 1'b0;
        end else if (loop_write_channel[channel]) begin
          accumulator_q[channel] <= new_q6;
          at_limit_q[channel] <= clamped_q6;
        end
        strobe_q[channel] <= host_write_channel[channel]
            || (loop_write_channel[channel] && code_changed);
      end
    end
  end

  // Drive the codes and strobes
  always_comb begin
    status.accumulator = accumulator_q;
    status.at_limit = at_limit_q;
    // Force the codes in reset, since the first reset clock still shows the old
    // accumulators
    for (int channel = 0; channel < GAIN_CHANNELS; channel++) begin
      gain_code[channel*CODE_W+:CODE_W] = rst_n ? accumulator_q[channel][ACC_W-1:CODE_FRAC_W]
          : CODE_RESET;
    end
    // A register cannot tell clock 0 from a reset clock, so rst_n masks the reset ones
    gain_strobe = strobe_q & {GAIN_CHANNELS{rst_n}};
  end

endmodule
