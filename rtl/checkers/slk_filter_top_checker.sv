// Filter top-level checker

module slk_filter_top_checker
  import slk_filter_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_axis_tvalid,
    input logic                       s_axis_tready,
    input logic                       s_axis_tlast,
    input logic                       m_axis_tvalid,
    input logic                       m_axis_tready,
    input logic [  FILTER_BEAT_W-1:0] m_axis_tdata,
    input logic                       m_axis_tlast,
    input logic                       psel,
    input logic                       penable,
    input logic [               31:0] prdata,
    input logic                       pready,
    input logic                       pslverr,
    input logic                       irq,
    input logic                       record_valid,
    input logic [FILTER_RECORD_W-1:0] record,
    input logic                       record_enable,
    input logic                       verdict_valid,
    input logic [FILTER_RECORD_W-1:0] verdict_record,
    input logic                       verdict_drop,
    input logic                       holding,
    input logic                       busy,
    input logic                       judge_empty,
    input logic                       output_empty
);

  localparam int unsigned AGE_W = 2;
  localparam int unsigned TALLY_W = 32;
  localparam int unsigned JUDGE_DELAY = L_JUDGE - 1;

  typedef logic [TALLY_W-1:0] tally_t;

  // Clocks since reset, saturating at 2
  logic   [      AGE_W-1:0]                      age_q;
  logic                                          first;
  logic                                          second;

  // Records on their way from the input to the verdict
  logic   [JUDGE_DELAY-1:0]                      judged_q;
  logic   [JUDGE_DELAY-1:0][FILTER_RECORD_W-1:0] judged_record_q;

  // Records in, out and dropped since reset
  tally_t                                        arrived_q;
  tally_t                                        sent_q;
  tally_t                                        dropped_q;
  tally_t                                        in_flight;
  logic                                          sent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (age_q != AGE_W'(2)) begin
      age_q <= age_q + AGE_W'(1);
    end
  end

  always_comb begin
    first = rst_n && age_q == AGE_W'(0);
    second = rst_n && age_q == AGE_W'(1);
    sent = m_axis_tvalid && m_axis_tready && m_axis_tlast;
    in_flight = arrived_q - sent_q - dropped_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      judged_q <= '0;
      arrived_q <= '0;
      sent_q <= '0;
      dropped_q <= '0;
    end else begin
      judged_q <= {judged_q[JUDGE_DELAY-2:0], record_valid};
      arrived_q <= arrived_q + tally_t'(record_valid);
      sent_q <= sent_q + tally_t'(sent);
      dropped_q <= dropped_q + tally_t'(verdict_valid && verdict_drop);
    end
  end

  always_ff @(posedge clk) begin
    judged_record_q <= {judged_record_q[JUDGE_DELAY-2:0], record};
  end

  // Ports in reset
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else $error("top: s_axis_tready high in reset");

  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid)
  else $error("top: m_axis_tvalid high in reset");

  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr)
  else $error("top: pready or pslverr high in reset");

  assert property (@(posedge clk) !rst_n |-> !irq)
  else $error("top: irq high in reset");

  // Clocks 0 and 1
  assert property (@(posedge clk) first |-> !s_axis_tready)
  else $error("top: s_axis_tready high in clock 0");

  assert property (@(posedge clk) first |-> !m_axis_tvalid)
  else $error("top: m_axis_tvalid high in clock 0");

  assert property (@(posedge clk) first |-> !pready)
  else $error("top: pready high in clock 0");

  assert property (@(posedge clk) second |-> s_axis_tready)
  else $error("top: s_axis_tready low in clock 1");

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled.

  // APB responses
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pready |-> psel && penable)
  else $error("top: pready outside an access phase");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pslverr |-> pready)
  else $error("top: pslverr without pready");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && psel && !penable |=> !pready ##1 !pready ##1 pready)
  else $error("top: access without exactly two wait states");

  // Known outputs
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !$isunknown(
      {s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr}
  ))
  else $error("top: a control output is unknown");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !$isunknown(irq))
  else $error("top: irq unknown");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pready |-> !$isunknown(prdata))
  else $error("top: prdata unknown with pready");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && m_axis_tvalid |-> !$isunknown(
      m_axis_tdata
  ))
  else $error("top: m_axis_tdata unknown while m_axis_tvalid is high");

  // Verdicts L_JUDGE clocks after the arrival, record unchanged
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> verdict_valid == judged_q[JUDGE_DELAY-1])
  else $error("top: verdict not L_JUDGE clocks after an arrival");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && verdict_valid |-> verdict_record == judged_record_q[JUDGE_DELAY-1])
  else $error("top: verdict record is not the record as it arrived");

  // First beat L_FILTER clocks after the arrival into an empty FIFO
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && record_valid ##JUDGE_DELAY verdict_valid && !verdict_drop && output_empty
      |-> ##(L_FILTER - L_JUDGE) m_axis_tvalid && !m_axis_tlast)
  else $error("top: first beat of a record not L_FILTER clocks after its arrival");

  // Parts of IDLE while a record is inside
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && record_valid |-> !judge_empty [* L_JUDGE])
  else $error("top: judge_empty while a record is in the judge");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && record_valid && record_enable |-> busy [* L_JUDGE])
  else $error("top: busy low while an enabled record is in the judge");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && verdict_valid && !verdict_drop |=> !output_empty)
  else $error("top: output_empty after a record was stored");

  // Records conserved
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> sent_q + dropped_q <= arrived_q)
  else $error("top: more records out and dropped than in");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> in_flight <= tally_t'(FILTER_FIFO_DEPTH))
  else $error("top: more records inside than the FIFO holds");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !holding && judge_empty && output_empty |-> in_flight == '0)
  else $error("top: idle parts all clear with records inside");

  // Cases reached
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && s_axis_tvalid && !s_axis_tready);

  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && s_axis_tvalid && s_axis_tready && s_axis_tlast && m_axis_tvalid && !m_axis_tready);

  cover property (@(posedge clk) disable iff (!rst_n) rst_n && pslverr);

  cover property (@(posedge clk) disable iff (!rst_n) rst_n && irq);

endmodule

bind slk_filter_top slk_filter_top_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tlast(s_axis_tlast),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tlast(m_axis_tlast),
    .psel(psel),
    .penable(penable),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .record_valid(records.valid),
    .record(records.record),
    .record_enable(records.enable),
    .verdict_valid(verdicts.valid),
    .verdict_record(verdicts.record),
    .verdict_drop(verdicts.drop),
    .holding(status.holding),
    .busy(status.busy),
    .judge_empty(status.judge_empty),
    .output_empty(status.output_empty)
);
