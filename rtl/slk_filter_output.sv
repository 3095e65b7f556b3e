// Filter record FIFO and output

module slk_filter_output
  import slk_filter_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = FILTER_FIFO_DEPTH
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
           slk_filter_verdict_if.output_unit                     verdicts,
           slk_filter_credit_if.output_unit                      credit,
           slk_filter_count_if.output_unit                       count,
           slk_filter_status_if.output_unit                      status,
    output logic                                                 m_axis_tvalid,
    input  logic                                                 m_axis_tready,
    output logic                             [FILTER_BEAT_W-1:0] m_axis_tdata,
    output logic                                                 m_axis_tlast
);

  localparam int unsigned INDEX_W = $clog2(FIFO_DEPTH);
  localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned CREDIT_W = COUNT_W + 1;
  localparam int unsigned CROSSTALK_BIT = slk_pkg::REC_FLAGS_LSB + FLAG_CROSSTALK;
  localparam int unsigned VETOED_BIT = slk_pkg::REC_FLAGS_LSB + FLAG_VETOED;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [CREDIT_W-1:0] credit_t;

  // Step an index round the FIFO
  function automatic index_t next_index(input index_t index);
    return index == index_t'(FIFO_DEPTH - 1) ? '0 : index + index_t'(1);
  endfunction

  // FIFO of whole records
  logic   [FILTER_RECORD_W-1:0] entries_q     [FIFO_DEPTH];
  index_t                       write_index_q;
  index_t                       read_index_q;
  count_t                       count_q;
  logic   [FILTER_RECORD_W-1:0] flagged;
  logic                         store;
  logic                         pop;
  count_t                       count_next;

  // Records accepted and not yet stored or dropped
  count_t                       pending_q;
  count_t                       pending_next;
  logic                         tready_q;

  // Master port
  logic                         valid_q;
  logic                         last_q;
  logic   [  FILTER_BEAT_W-1:0] data_q;
  logic                         load;
  logic                         valid_next;
  logic                         last_next;
  index_t                       beat_index;
  logic   [FILTER_RECORD_W-1:0] beat_entry;
  logic   [  FILTER_BEAT_W-1:0] beat_next;
  logic                         record_out_q;

  // Set the flags of a kept record
  always_comb begin
    flagged = verdicts.record;
    flagged[CROSSTALK_BIT] = verdicts.record[CROSSTALK_BIT] || verdicts.tag_crosstalk;
    flagged[VETOED_BIT] = verdicts.record[VETOED_BIT] || verdicts.tag_vetoed;
    store = verdicts.valid && !verdicts.drop;
    pop = valid_q && last_q && m_axis_tready;
  end

  // Store kept records
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < FIFO_DEPTH; entry++) begin
      if (store && write_index_q == index_t'(entry)) begin
        entries_q[entry] <= flagged;
      end
    end
  end

  // Keep a record in the count until its second beat has left
  always_comb begin
    count_next = count_q + count_t'(store) - count_t'(pop);
    pending_next = pending_q + count_t'(credit.hold) - count_t'(credit.release_held)
        - count_t'(verdicts.valid);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index_q <= '0;
      read_index_q <= '0;
      count_q <= '0;
      pending_q <= '0;
      tready_q <= 1'b0;
    end else begin
      if (store) begin
        write_index_q <= next_index(write_index_q);
      end
      if (pop) begin
        read_index_q <= next_index(read_index_q);
      end
      count_q <= count_next;
      pending_q <= pending_next;
      tready_q <= credit_t'(count_next) + credit_t'(pending_next) + credit_t'(1)
          <= credit_t'(FIFO_DEPTH);
    end
  end

  // Gate ready with the reset
  // The flop still holds its old value in the first clock of a reset, and the port must be
  // low in every reset clock.
  assign credit.tready = tready_q && rst_n;

  // Pick the next beat
  // The head stays in the FIFO while it is sent, so the next record sits one entry on.
  always_comb begin
    load = !valid_q || m_axis_tready;
    if (valid_q && !last_q) begin
      valid_next = 1'b1;
      last_next  = 1'b1;
      beat_index = read_index_q;
    end else begin
      valid_next = valid_q ? count_q > count_t'(1) : count_q != '0;
      last_next  = 1'b0;
      beat_index = valid_q ? next_index(read_index_q) : read_index_q;
    end
    beat_entry = entries_q[beat_index];
    beat_next = last_next ? beat_entry[FILTER_BEAT_W+:FILTER_BEAT_W] : beat_entry[0+:FILTER_BEAT_W];
  end

  // Send the beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      last_q  <= 1'b0;
    end else if (load) begin
      valid_q <= valid_next;
      last_q  <= last_next;
    end
  end

  always_ff @(posedge clk) begin
    if (load && valid_next) begin
      data_q <= beat_next;
    end
  end

  // Gate TVALID with the reset for the same reason as ready
  assign m_axis_tvalid = valid_q && rst_n;
  assign m_axis_tdata  = data_q;
  assign m_axis_tlast  = last_q;

  // Strobe the sent records
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_out_q <= 1'b0;
    end else begin
      record_out_q <= pop;
    end
  end

  assign count.record_out = record_out_q;
  assign status.output_empty = count_q == '0 && !valid_q;

endmodule
