// Event history

module slk_analyzer_history
  import slk_analyzer_pkg::*;
#(
    parameter int unsigned DEPTH = HISTORY_DEPTH
) (
    input logic                           clk,
    input logic                           rst_n,
          slk_analyzer_control_if.history control,
          slk_analyzer_event_if.sink      events,
          slk_analyzer_read_if.history    gate_trigger,
          slk_analyzer_read_if.history    ra_enter,
          slk_analyzer_read_if.history    ra_leave,
          slk_analyzer_read_if.history    a_enter,
          slk_analyzer_read_if.history    a_leave,
          slk_analyzer_read_if.history    rossi_trigger
);

  localparam int unsigned READER_INDEX_W = $clog2(READER_COUNT);
  localparam int unsigned BUFFERED_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned SLOT_W = $clog2(PREFETCH_DEPTH);
  localparam int unsigned ADDRESS_W = $clog2(DEPTH);

  // Refuse a prefetch depth the buffers are not built for
  if (PREFETCH_DEPTH < 2 || (PREFETCH_DEPTH & (PREFETCH_DEPTH - 1)) != 0) begin : gen_bad_prefetch
    $fatal(1, "slk_analyzer_history: PREFETCH_DEPTH must be a power of two from 2");
  end

  // Keep the positions comparable as serial numbers
  if (DEPTH < 2 || DEPTH > HISTORY_DEPTH || (DEPTH & (DEPTH - 1)) != 0) begin : gen_bad_depth
    $fatal(1, "slk_analyzer_history: DEPTH must be a power of two from 2 to HISTORY_DEPTH");
  end

  // Reader ports gathered
  logic               [   READER_COUNT-1:0]                     read_valid;
  logic               [   READER_COUNT-1:0]                     read_ready;
  slk_history_entry_t [   READER_COUNT-1:0]                     read_entry;
  slk_history_ptr_t   [   READER_COUNT-1:0]                     read_index;
  logic               [   READER_COUNT-1:0]                     pop;

  // Write side
  logic                                                         enable;
  logic                                                         write;
  slk_history_ptr_t                                             write_ptr_q;

  // Reader state
  slk_history_ptr_t   [   READER_COUNT-1:0]                     pop_ptr_q;
  slk_history_ptr_t   [   READER_COUNT-1:0]                     fetch_ptr_q;
  slk_history_ptr_t   [   READER_COUNT-1:0]                     backlog_q;
  logic               [   READER_COUNT-1:0][    BUFFERED_W-1:0] buffered_q;
  logic               [   READER_COUNT-1:0][        SLOT_W-1:0] head_q;
  logic               [   READER_COUNT-1:0][        SLOT_W-1:0] tail_q;
  logic               [   READER_COUNT-1:0]                     return_q;
  slk_history_entry_t [   READER_COUNT-1:0][PREFETCH_DEPTH-1:0] slot_q;

  // Arbitration and RAM
  logic               [   READER_COUNT-1:0]                     eligible;
  logic               [   READER_COUNT-1:0]                     later;
  logic               [   READER_COUNT-1:0]                     candidates;
  logic               [   READER_COUNT-1:0]                     grant;
  logic               [ READER_INDEX_W-1:0]                     grant_index;
  logic               [ READER_INDEX_W-1:0]                     last_grant_q;
  logic                                                         ram_enable;
  logic               [      ADDRESS_W-1:0]                     ram_address;
  logic               [      ADDRESS_W-1:0]                     read_address;
  logic               [HISTORY_ENTRY_W-1:0]                     ram_read_data;

  // Connect the reader ports
  assign gate_trigger.valid = read_valid[READER_GATE_TRIGGER];
  assign gate_trigger.entry = read_entry[READER_GATE_TRIGGER];
  assign gate_trigger.index = read_index[READER_GATE_TRIGGER];
  assign read_ready[READER_GATE_TRIGGER] = gate_trigger.ready;

  assign ra_enter.valid = read_valid[READER_RA_ENTER];
  assign ra_enter.entry = read_entry[READER_RA_ENTER];
  assign ra_enter.index = read_index[READER_RA_ENTER];
  assign read_ready[READER_RA_ENTER] = ra_enter.ready;

  assign ra_leave.valid = read_valid[READER_RA_LEAVE];
  assign ra_leave.entry = read_entry[READER_RA_LEAVE];
  assign ra_leave.index = read_index[READER_RA_LEAVE];
  assign read_ready[READER_RA_LEAVE] = ra_leave.ready;

  assign a_enter.valid = read_valid[READER_A_ENTER];
  assign a_enter.entry = read_entry[READER_A_ENTER];
  assign a_enter.index = read_index[READER_A_ENTER];
  assign read_ready[READER_A_ENTER] = a_enter.ready;

  assign a_leave.valid = read_valid[READER_A_LEAVE];
  assign a_leave.entry = read_entry[READER_A_LEAVE];
  assign a_leave.index = read_index[READER_A_LEAVE];
  assign read_ready[READER_A_LEAVE] = a_leave.ready;

  assign rossi_trigger.valid = read_valid[READER_ROSSI_TRIGGER];
  assign rossi_trigger.entry = read_entry[READER_ROSSI_TRIGGER];
  assign rossi_trigger.index = read_index[READER_ROSSI_TRIGGER];
  assign read_ready[READER_ROSSI_TRIGGER] = rossi_trigger.ready;

  // Take writes only while enabled
  always_comb begin
    enable = control.enable;
    write  = enable && events.valid;
  end

  // Report full when any reader holds a whole history of unpopped entries
  always_comb begin
    events.full = 1'b0;
    for (int reader = 0; reader < READER_COUNT; reader++) begin
      events.full = events.full || backlog_q[reader] >= HISTORY_PTR_W'(DEPTH);
    end
    events.full = events.full && enable;
  end

  // Present the buffer heads
  always_comb begin
    for (int reader = 0; reader < READER_COUNT; reader++) begin
      read_valid[reader] = enable && buffered_q[reader] != '0;
      read_entry[reader] = slot_q[reader][head_q[reader]];
      read_index[reader] = pop_ptr_q[reader];
      pop[reader] = read_valid[reader] && read_ready[reader];
    end
  end

  // Find readers with buffer space and an unread written entry
  // A pop does not free space for a grant in the same clock. This keeps the
  // readers' ready off the path to the RAM address.
  always_comb begin
    for (int reader = 0; reader < READER_COUNT; reader++) begin
      eligible[reader] = enable && fetch_ptr_q[reader] != write_ptr_q
          && BUFFERED_W'(return_q[reader]) + buffered_q[reader] < BUFFERED_W'(PREFETCH_DEPTH);
    end
  end

  // Grant the RAM round robin, after the write
  always_comb begin
    for (int reader = 0; reader < READER_COUNT; reader++) begin
      later[reader] = READER_INDEX_W'(reader) > last_grant_q;
    end
    candidates = (eligible & later) != '0 ? eligible & later : eligible;

    grant = '0;
    grant_index = '0;
    for (int reader = READER_COUNT - 1; reader >= 0; reader--) begin
      if (candidates[reader]) begin
        grant = '0;
        grant[reader] = 1'b1;
        grant_index = READER_INDEX_W'(reader);
      end
    end
    if (write) begin
      grant = '0;
    end
  end

  // Address the RAM
  always_comb begin
    read_address = '0;
    for (int reader = 0; reader < READER_COUNT; reader++) begin
      if (grant[reader]) begin
        read_address = read_address | fetch_ptr_q[reader][ADDRESS_W-1:0];
      end
    end
    ram_enable  = write || grant != '0;
    ram_address = write ? write_ptr_q[ADDRESS_W-1:0] : read_address;
  end

  slk_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(HISTORY_ENTRY_W)
  ) u_ram (
      .clk(clk),
      .enable(ram_enable),
      .write(write),
      .address(ram_address),
      .write_data(events.entry),
      .read_data(ram_read_data)
  );

  // Advance the pointers, cleared while disabled
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      write_ptr_q  <= '0;
      pop_ptr_q    <= '0;
      fetch_ptr_q  <= '0;
      backlog_q    <= '0;
      buffered_q   <= '0;
      head_q       <= '0;
      tail_q       <= '0;
      return_q     <= '0;
      last_grant_q <= READER_INDEX_W'(READER_COUNT - 1);
    end else begin
      if (write) begin
        write_ptr_q <= write_ptr_q + HISTORY_PTR_W'(1);
      end
      return_q <= grant;
      if (grant != '0) begin
        last_grant_q <= grant_index;
      end
      for (int reader = 0; reader < READER_COUNT; reader++) begin
        if (pop[reader]) begin
          pop_ptr_q[reader] <= pop_ptr_q[reader] + HISTORY_PTR_W'(1);
          head_q[reader] <= head_q[reader] + SLOT_W'(1);
        end
        if (grant[reader]) begin
          fetch_ptr_q[reader] <= fetch_ptr_q[reader] + HISTORY_PTR_W'(1);
        end
        if (return_q[reader]) begin
          tail_q[reader] <= tail_q[reader] + SLOT_W'(1);
        end
        if (return_q[reader] && !pop[reader]) begin
          buffered_q[reader] <= buffered_q[reader] + BUFFERED_W'(1);
        end else if (!return_q[reader] && pop[reader]) begin
          buffered_q[reader] <= buffered_q[reader] - BUFFERED_W'(1);
        end
        if (write && !pop[reader]) begin
          backlog_q[reader] <= backlog_q[reader] + HISTORY_PTR_W'(1);
        end else if (!write && pop[reader]) begin
          backlog_q[reader] <= backlog_q[reader] - HISTORY_PTR_W'(1);
        end
      end
    end
  end

  // Register the late RAM data straight into the buffer slot
  always_ff @(posedge clk) begin
    for (int reader = 0; reader < READER_COUNT; reader++) begin
      if (return_q[reader]) begin
        slot_q[reader][tail_q[reader]] <= slk_history_entry_t'(ram_read_data);
      end
    end
  end

endmodule
