// Merger layout harness

module slk_merger_layout
  import slk_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  slk_time_t                   now,
    input  logic                        record_valid,
    input  slk_record_t                 record_payload,
    output logic                        m_axis_tvalid,
    input  logic                        m_axis_tready,
    output logic        [   BEAT_W-1:0] m_axis_tdata,
    output logic                        m_axis_tlast,
    output logic                        drop_valid,
    output logic        [CHANNEL_W-1:0] drop_channel,
    output logic                        sent_valid,
    output logic        [CHANNEL_W-1:0] sent_channel,
    output slk_class_e                  sent_class,
    output logic                        sent_pileup,
    output logic                        empty
);

  slk_record_if records ();

  // Flatten the record interface
  assign records.valid   = record_valid;
  assign records.payload = record_payload;

  slk_merger u_merger (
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
      .empty        (empty)
  );

endmodule
