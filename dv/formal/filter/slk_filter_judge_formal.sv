// Filter judge formal harness

module slk_filter_judge_formal
  import slk_filter_pkg::*;
(
    input logic                                                       clk,
    input logic                                                       reset_request,
    input logic                                                       record_valid,
    input logic                 [                FILTER_RECORD_W-1:0] record,
    input logic                                                       record_enable,
    input logic                                                       record_fresh,
    input slk_filter_settings_t                                       settings_value,
    input logic                 [FILTER_CHANNELS*FILTER_CHANNELS-1:0] neighbors_value
);

  localparam int unsigned JUDGE_STAGES = L_JUDGE - 1;

  // Reset in the first clock and whenever asked
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_request;

  // Judge with every input free
  slk_filter_config_if settings ();
  slk_filter_record_if records ();
  slk_filter_verdict_if verdicts ();
  slk_filter_count_if count ();
  slk_filter_status_if status ();

  assign settings.enable = 1'b0;
  assign settings.rules  = settings_value;

  for (genvar channel = 0; channel < FILTER_CHANNELS; channel++) begin : g_neighbors
    assign settings.neighbors[channel] = neighbors_value[channel*FILTER_CHANNELS+:FILTER_CHANNELS];
  end

  assign records.valid  = record_valid;
  assign records.record = record;
  assign records.fields = slk_filter_fields(record);
  assign records.enable = record_enable;
  assign records.fresh  = record_fresh;

  slk_filter_judge u_judge (
      .clk(clk),
      .rst_n(rst_n),
      .settings(settings.judge),
      .records(records.sink),
      .verdicts(verdicts.judge),
      .count(count.judge),
      .status(status.judge)
  );

  // Records on their way to the verdict
  logic [JUDGE_STAGES-1:0]                      valid_q;
  logic [JUDGE_STAGES-1:0][FILTER_RECORD_W-1:0] record_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[JUDGE_STAGES-2:0], record_valid};
    end
    record_q <= {record_q[JUDGE_STAGES-2:0], record};
  end

  // Every record gets one verdict, L_JUDGE - 1 clocks on, carrying it unchanged
  always_comb begin
    if (rst_n) begin
      assert (verdicts.valid == valid_q[JUDGE_STAGES-1]);
      if (verdicts.valid) assert (verdicts.record == record_q[JUDGE_STAGES-1]);
      if (verdicts.drop || verdicts.tag_crosstalk || verdicts.tag_vetoed) assert (verdicts.valid);
      assert (count.dropped == verdicts.drop);
      if (count.crosstalk || count.vetoed || count.order_error) assert (verdicts.valid);
    end
  end

endmodule
