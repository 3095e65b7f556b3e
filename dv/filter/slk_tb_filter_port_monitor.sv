// Stream and interrupt assertions at the filter's ports

module slk_tb_filter_port_monitor (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axis_tvalid,
    input logic         s_axis_tready,
    input logic [127:0] s_axis_tdata,
    input logic         s_axis_tlast,
    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic [127:0] m_axis_tdata,
    input logic         m_axis_tlast,
    input logic         irq
);

  logic output_odd;
  logic powered;

  // Skip the first edge after power-up, before which no flop has seen the reset
  initial powered = 1'b0;
  always @(posedge clk) powered <= 1'b1;

  // Track the beat within an output record
  always_ff @(posedge clk) begin
    if (!rst_n) output_odd <= 1'b0;
    else if (m_axis_tvalid && m_axis_tready) output_odd <= !output_odd;
  end

  // Outputs in reset and in clock 0
  quiet_in_reset :
  assert property (@(posedge clk) powered && !rst_n |-> !s_axis_tready && !m_axis_tvalid && !irq)
  else $error("filter: s_axis_tready, m_axis_tvalid or irq high while rst_n is low");

  no_input_transfer_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(s_axis_tvalid && s_axis_tready))
  else $error("filter: input beat transferred while rst_n is low");

  input_ready_low_at_clock_zero :
  assert property (@(posedge clk) !rst_n ##1 rst_n |-> !s_axis_tready)
  else $error("filter: s_axis_tready high in clock 0");

  output_quiet_at_clock_zero :
  assert property (@(posedge clk) !rst_n ##1 rst_n |-> !m_axis_tvalid)
  else $error("filter: m_axis_tvalid in clock 0");

  known_outputs :
  assert property (@(posedge clk) powered |-> !$isunknown(
      s_axis_tready
  ) && !$isunknown(
      m_axis_tvalid
  ) && !$isunknown(
      irq
  ))
  else $error("filter: s_axis_tready, m_axis_tvalid or irq unknown");

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled.

  // Output master rules
  output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ))
  else $error("filter: output beat changed or withdrawn before the handshake");

  output_last_on_second_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && m_axis_tvalid |-> m_axis_tlast == output_odd)
  else $error("filter: m_axis_tlast not on the second beat of a record");

  output_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && m_axis_tvalid |-> !$isunknown(
      m_axis_tdata
  ) && !$isunknown(
      m_axis_tlast
  ))
  else $error("filter: output beat unknown");

  // Source side, for the bus-functional model
  input_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tlast
  ))
  else $error("filter: input beat changed or withdrawn before the handshake");

  // Cover points
  cover_input_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && s_axis_tvalid && !s_axis_tready);
  cover_input_stalled_long :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && (s_axis_tvalid && !s_axis_tready) [* 64]);
  cover_credit_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_axis_tvalid && !m_axis_tready && s_axis_tvalid && !s_axis_tready);
  cover_output_held_long :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && (m_axis_tvalid && !m_axis_tready) [* 1000]);
  cover_output_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_axis_tvalid && m_axis_tready && m_axis_tlast ##1 m_axis_tvalid && m_axis_tready);
  cover_input_at_clock_zero :
  cover property (@(posedge clk) !rst_n ##1 rst_n && s_axis_tvalid);
  cover_reset_with_output :
  cover property (@(posedge clk) rst_n && m_axis_tvalid ##1 !rst_n);

  // Cover counts for the end of the run
  int   input_stall_clocks;
  int   credit_limit_clocks;
  int   longest_output_hold;
  int   output_hold;
  int   output_back_to_back;
  int   clock_zero_beats;
  int   resets_with_output;
  logic previous_last;
  logic previous_output;
  logic previous_rst_n;

  initial begin
    input_stall_clocks = 0;
    credit_limit_clocks = 0;
    longest_output_hold = 0;
    output_hold = 0;
    output_back_to_back = 0;
    clock_zero_beats = 0;
    resets_with_output = 0;
    previous_last = 1'b0;
    previous_output = 1'b0;
    previous_rst_n = 1'b0;
  end

  always @(posedge clk) begin
    previous_last   <= rst_n && m_axis_tvalid && m_axis_tready && m_axis_tlast;
    previous_output <= rst_n && m_axis_tvalid;
    previous_rst_n  <= rst_n;
    if (!rst_n) begin
      output_hold <= 0;
      if (previous_output) resets_with_output <= resets_with_output + 1;
    end else begin
      if (s_axis_tvalid && !s_axis_tready) input_stall_clocks <= input_stall_clocks + 1;
      if (m_axis_tvalid && !m_axis_tready && s_axis_tvalid && !s_axis_tready)
        credit_limit_clocks <= credit_limit_clocks + 1;
      output_hold <= m_axis_tvalid && !m_axis_tready ? output_hold + 1 : 0;
      if (output_hold + 1 > longest_output_hold && m_axis_tvalid && !m_axis_tready)
        longest_output_hold <= output_hold + 1;
      if (previous_last && m_axis_tvalid && m_axis_tready) output_back_to_back <= output_back_to_back + 1;
      if (!previous_rst_n && s_axis_tvalid) clock_zero_beats <= clock_zero_beats + 1;
    end
  end

  final begin
    $display("[tb] cover filter ports: %0d input stall clocks, %0d at the credit limit, longest output hold %0d",
             input_stall_clocks, credit_limit_clocks, longest_output_hold);
    $display(
        "[tb] cover filter ports: %0d back-to-back output records, %0d beats offered in clock 0, %0d resets with an output beat",
        output_back_to_back, clock_zero_beats, resets_with_output);
  end

endmodule
