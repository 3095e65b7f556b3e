// Filter registers checker

module slk_filter_registers_checker
  import slk_filter_pkg::*;
#(
    parameter int unsigned CHANNEL_COUNT_W = FILTER_CHANNEL_COUNT_W
) (
    input logic                                                                    clk,
    input logic                                                                    rst_n,
    input logic                                                                    psel,
    input logic                                                                    penable,
    input logic                                                                    pwrite,
    input logic                 [                    15:0]                         paddr,
    input logic                 [                    31:0]                         pwdata,
    input logic                 [                     3:0]                         pstrb,
    input logic                 [                    31:0]                         prdata,
    input logic                                                                    pready,
    input logic                                                                    pslverr,
    input logic                                                                    irq,
    input logic                                                                    enable,
    input logic                 [                     1:0]                         irq_mask,
    input logic                 [                     1:0]                         sticky,
    input logic                 [                     1:0]                         sticky_set,
    input logic                 [                     1:0]                         sticky_clear,
    input logic                                                                    idle,
    input slk_filter_settings_t                                                    settings,
    input logic                 [     FILTER_CHANNELS-1:0][   FILTER_CHANNELS-1:0] neighbors,
    input logic                                                                    holding,
    input logic                                                                    busy,
    input logic                                                                    judge_empty,
    input logic                                                                    output_empty,
    input logic                                                                    record_in,
    input logic                                                                    frame_error,
    input logic                                                                    dropped,
    input logic                                                                    crosstalk,
    input logic                                                                    vetoed,
    input logic                                                                    order_error,
    input logic                 [    FILTER_CHANNEL_W-1:0]                         channel,
    input logic                                                                    record_out,
    input logic                 [FILTER_COUNTER_COUNT-1:0]                         increment,
    input logic                 [FILTER_COUNTER_COUNT-1:0][FILTER_COUNTER_W/2-1:0] low,
    input logic                 [FILTER_COUNTER_COUNT-1:0]                         carry,
    input logic                 [FILTER_COUNTER_COUNT-1:0][FILTER_COUNTER_W/2-1:0] high,
    input logic                 [     FILTER_CHANNELS-1:0][   CHANNEL_COUNT_W-1:0] crosstalk_counts,
    input logic                 [     FILTER_CHANNELS-1:0][   CHANNEL_COUNT_W-1:0] vetoed_counts,
    input logic                                                                    ready_now,
    input logic                                                                    write_pending,
    input logic                                                                    setting_pending
);

  localparam int unsigned ACCESS_COUNT_W = 3;
  localparam int unsigned PAST_W = 3;
  localparam logic [ACCESS_COUNT_W-1:0] READY_COUNT = ACCESS_COUNT_W'(FILTER_WAIT_STATES);
  localparam int unsigned PORT_DELAY = L_COUNT - 2;
  localparam int unsigned JUDGE_DELAY = L_COUNT - L_JUDGE - 1;
  localparam int unsigned STICKY_ORDER = 0;
  localparam int unsigned STICKY_FRAME = 1;
  localparam int unsigned STICKY_LSB = FILTER_STATUS_ORDER_ERROR;
  localparam int unsigned SETTING_W = $bits(
      slk_filter_settings_t
  ) + FILTER_CHANNELS * FILTER_CHANNELS;
  localparam int unsigned CONTROL_W = SETTING_W + 3;
  localparam logic [15:0] COUNTERS_END = FILTER_ADDR_COUNTERS + 16'(8 * FILTER_COUNTER_COUNT);
  localparam logic [15:0] NEIGHBORS_END = FILTER_ADDR_NEIGHBORS + 16'(4 * FILTER_CHANNELS);
  localparam logic [15:0] CROSSTALK_END = FILTER_ADDR_CHANNEL_CROSSTALK + 16'(4 * FILTER_CHANNELS);
  localparam logic [15:0] VETOED_END = FILTER_ADDR_CHANNEL_VETOED + 16'(4 * FILTER_CHANNELS);

  typedef logic [FILTER_COUNTER_W-1:0] counter_t;
  typedef logic [CHANNEL_COUNT_W-1:0] channel_count_t;

  logic           [      ACCESS_COUNT_W-1:0] access_count_q;
  logic           [              PAST_W-1:0] past_count_q;
  counter_t       [FILTER_COUNTER_COUNT-1:0] value;
  counter_t       [FILTER_COUNTER_COUNT-1:0] expected_q;
  logic           [FILTER_COUNTER_COUNT-1:0] miscounted;
  logic                                      crosstalk_delay_q  [2];
  logic                                      vetoed_delay_q     [2];
  logic           [    FILTER_CHANNEL_W-1:0] channel_delay_q    [2];
  channel_count_t [     FILTER_CHANNELS-1:0] crosstalk_before_q;
  channel_count_t [     FILTER_CHANNELS-1:0] vetoed_before_q;
  logic           [     FILTER_CHANNELS-1:0] crosstalk_wrong;
  logic           [     FILTER_CHANNELS-1:0] vetoed_wrong;
  logic           [     FILTER_CHANNELS-1:0] crosstalk_full;
  logic           [     FILTER_CHANNELS-1:0] vetoed_full;
  logic           [           SETTING_W-1:0] setting_bits;
  logic           [           CONTROL_W-1:0] control_bits;
  logic                                      status_write_q;
  logic           [                     1:0] ones_written_q;
  logic           [                     1:0] cleared_by_write;
  logic                                      locked_q;
  logic                                      locked_twice_q;
  logic                                      mapped;
  logic                                      read_only;
  logic                                      setting_address;
  logic                                      action_invalid;
  logic                                      counter_read;
  logic                                      channel_read;
  logic           [                     2:0] counter_index;
  logic           [    FILTER_CHANNEL_W-1:0] channel_index;
  counter_t       [FILTER_COUNTER_COUNT-1:0] value_before_q;
  logic           [                    31:0] held_high_q;

  // Count the clocks of the access phase and the clocks since reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_count_q <= '0;
      past_count_q   <= '0;
    end else begin
      if (past_count_q != '1) begin
        past_count_q <= past_count_q + 1'b1;
      end
      if (!(psel && penable) || pready) begin
        access_count_q <= '0;
      end else begin
        access_count_q <= access_count_q + 1'b1;
      end
    end
  end

  // Rebuild every split counter as one value and predict the next
  for (genvar counter = 0; counter < FILTER_COUNTER_COUNT; counter++) begin : gen_value
    assign value[counter] = {high[counter], low[counter]}
        + (counter_t'(carry[counter]) << (FILTER_COUNTER_W / 2));
  end

  always_ff @(posedge clk) begin
    for (int counter = 0; counter < FILTER_COUNTER_COUNT; counter++) begin
      expected_q[counter] <= value[counter] + counter_t'(increment[counter]);
    end
  end

  always_comb begin
    for (int counter = 0; counter < FILTER_COUNTER_COUNT; counter++) begin
      miscounted[counter] = value[counter] != expected_q[counter];
    end
  end

  // Predict the per-channel counts from the judge's strobes two clocks back
  always_ff @(posedge clk) begin
    crosstalk_delay_q[0] <= crosstalk;
    crosstalk_delay_q[1] <= crosstalk_delay_q[0];
    vetoed_delay_q[0] <= vetoed;
    vetoed_delay_q[1] <= vetoed_delay_q[0];
    channel_delay_q[0] <= channel;
    channel_delay_q[1] <= channel_delay_q[0];
    crosstalk_before_q <= crosstalk_counts;
    vetoed_before_q <= vetoed_counts;
  end

  always_comb begin
    for (int index = 0; index < FILTER_CHANNELS; index++) begin
      crosstalk_full[index] = crosstalk_before_q[index] == '1;
      vetoed_full[index] = vetoed_before_q[index] == '1;
      crosstalk_wrong[index] = crosstalk_counts[index] != crosstalk_before_q[index]
          + channel_count_t'(crosstalk_delay_q[1] && channel_delay_q[1] == FILTER_CHANNEL_W'(index)
          && !crosstalk_full[index]);
      vetoed_wrong[index] = vetoed_counts[index] != vetoed_before_q[index]
          + channel_count_t'(vetoed_delay_q[1] && channel_delay_q[1] == FILTER_CHANNEL_W'(index)
          && !vetoed_full[index]);
    end
  end

  // Decode the address on its own
  assign mapped = paddr[1:0] == 2'b00 && (paddr <= FILTER_ADDR_VETO_CHANNELS
      || (paddr >= FILTER_ADDR_COUNTERS && paddr < COUNTERS_END)
      || (paddr >= FILTER_ADDR_NEIGHBORS && paddr < NEIGHBORS_END)
      || (paddr >= FILTER_ADDR_CHANNEL_CROSSTALK && paddr < CROSSTALK_END)
      || (paddr >= FILTER_ADDR_CHANNEL_VETOED && paddr < VETOED_END));
  assign read_only = paddr == FILTER_ADDR_ID || paddr == FILTER_ADDR_VERSION
      || (paddr >= FILTER_ADDR_COUNTERS && paddr < FILTER_ADDR_NEIGHBORS)
      || paddr >= FILTER_ADDR_CHANNEL_CROSSTALK;
  assign setting_address = (paddr >= FILTER_ADDR_XT_ACTION && paddr <= FILTER_ADDR_VETO_CHANNELS)
      || (paddr >= FILTER_ADDR_NEIGHBORS && paddr < NEIGHBORS_END);
  assign action_invalid = (paddr == FILTER_ADDR_XT_ACTION || paddr == FILTER_ADDR_VETO_ACTION)
      && (pstrb == '0 || pstrb[0]) && pwdata[1:0] == 2'd3;
  assign counter_read = pready && !pwrite && !pslverr && paddr >= FILTER_ADDR_COUNTERS
      && paddr < COUNTERS_END;
  assign channel_read = pready && !pwrite && !pslverr && paddr >= FILTER_ADDR_CHANNEL_CROSSTALK;
  assign counter_index = paddr[5:3];
  assign channel_index = paddr[5:2];

  // Remember the lock, the counters and the held high word of the clocks before
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
      locked_twice_q <= 1'b0;
      held_high_q <= '0;
    end else begin
      locked_q <= enable || busy;
      locked_twice_q <= locked_q;
      if (counter_read && !paddr[2]) begin
        held_high_q <= value_before_q[counter_index][FILTER_COUNTER_W-1-:32];
      end
    end
    value_before_q <= value;
  end

  // Gather everything a write can set
  assign setting_bits = {settings, neighbors};
  assign control_bits = {setting_bits, enable, irq_mask};

  // Remember an accepted STATUS write and the ones it wrote
  always_ff @(posedge clk) begin
    status_write_q <= pready && pwrite && !pslverr && paddr == FILTER_ADDR_STATUS && pstrb[1];
    ones_written_q <= pwdata[STICKY_LSB+:2];
  end

  assign cleared_by_write = status_write_q ? ones_written_q : '0;

  // APB protocol
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr && prdata == '0 && !irq)
  else $error("filter registers: APB outputs or irq not low in reset");

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled, and an attempt that
  // looks back needs the clocks it reads out of reset.

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pready |-> psel && penable)
  else $error("filter registers: pready outside an access phase");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && psel && penable |-> pready == (access_count_q == READY_COUNT))
  else $error("filter registers: pready not in the third access clock");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pslverr |-> pready && prdata == '0)
  else $error("filter registers: pslverr without pready or with data");

  // Writes
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && pready && (pslverr || !pwrite || pstrb == '0) |=> $stable(
      control_bits
  ))
  else $error("filter registers: a refused, empty or read access changed a register");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && past_count_q != '0 && $changed(
      control_bits
  ) |-> $past(
      pready && pwrite && !pslverr
  ))
  else $error("filter registers: a register changed without an accepted write");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && past_count_q != '0 && $changed(
      setting_bits
  ) |-> !locked_q && !locked_twice_q)
  else $error("filter registers: a setting changed while the judge was locked");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> settings.xt_action <= ACTION_DROP && settings.veto_action <= ACTION_DROP)
  else $error("filter registers: an action holds 3");

  // Refused accesses
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pready && !mapped |-> pslverr)
  else $error("filter registers: access to unmapped or unaligned 0x%04h not refused", paddr);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && pready && pwrite && read_only |-> pslverr)
  else $error("filter registers: write to read-only 0x%04h not refused", paddr);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && past_count_q != '0 && pready && pwrite && setting_address && locked_q |-> pslverr)
  else $error("filter registers: settings write to 0x%04h while locked not refused", paddr);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && pready && pwrite && action_invalid |-> pslverr)
  else $error("filter registers: action write of 3 not refused");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && past_count_q != '0 && pslverr |->
      !mapped || (pwrite && (read_only || (setting_address && locked_q) || action_invalid)))
  else $error("filter registers: access to 0x%04h refused without a reason", paddr);

  // Counter reads
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && past_count_q != '0 && counter_read && !paddr[2]
      |-> prdata == value_before_q[counter_index][31:0])
  else $error("filter registers: low word read at 0x%04h is not the count", paddr);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && counter_read && paddr[2] |-> prdata == held_high_q)
  else $error("filter registers: high word read at 0x%04h is not the held word", paddr);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && past_count_q != '0 && channel_read |-> prdata == 32'(paddr[7]
      ? vetoed_before_q[channel_index] : crosstalk_before_q[channel_index]))
  else $error("filter registers: channel count read at 0x%04h is not the count", paddr);

  // Counters
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && past_count_q != '0 |-> miscounted == '0)
  else $error("filter registers: counters %b did not add their increments", miscounted);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && 32'(past_count_q) >= PORT_DELAY |->
      increment[FILTER_COUNT_RECORDS_IN] == $past(
      record_in, PORT_DELAY
  ) && increment[FILTER_COUNT_FRAME_ERRORS] == $past(
      frame_error, PORT_DELAY
  ) && increment[FILTER_COUNT_RECORDS_OUT] == $past(
      record_out, PORT_DELAY
  ))
  else $error("filter registers: input or output increments not L_COUNT clocks after their events");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && 32'(past_count_q) >= JUDGE_DELAY |->
      increment[FILTER_COUNT_DROPPED] == $past(
      dropped, JUDGE_DELAY
  ) && increment[FILTER_COUNT_CROSSTALK] == $past(
      crosstalk, JUDGE_DELAY
  ) && increment[FILTER_COUNT_VETOED] == $past(
      vetoed, JUDGE_DELAY
  ) && increment[FILTER_COUNT_ORDER_ERRORS] == $past(
      order_error, JUDGE_DELAY
  ))
  else $error("filter registers: judge increments not L_COUNT clocks after their arrivals");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && 32'(past_count_q) >= 2 |-> crosstalk_wrong == '0)
  else $error("filter registers: channel CROSSTALK counts %b miscounted", crosstalk_wrong);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && 32'(past_count_q) >= 2 |-> vetoed_wrong == '0)
  else $error("filter registers: channel VETOED counts %b miscounted", vetoed_wrong);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && past_count_q != '0 && $past(
      crosstalk || vetoed
  ) |-> !(crosstalk || vetoed))
  else $error("filter registers: channel strobes in consecutive clocks");

  // Sticky bits and interrupt
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && order_error |-> ##(JUDGE_DELAY + 1) sticky[STICKY_ORDER])
  else $error("filter registers: ORDER_ERROR not set L_COUNT clocks after its event");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && frame_error |-> ##(PORT_DELAY + 1) sticky[STICKY_FRAME])
  else $error("filter registers: FRAME_ERROR not set L_COUNT clocks after its event");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && 32'(past_count_q) >= JUDGE_DELAY + 1 && $rose(
      sticky[STICKY_ORDER]
  ) |-> $past(
      order_error, JUDGE_DELAY + 1
  ))
  else $error("filter registers: ORDER_ERROR set without an order error");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && 32'(past_count_q) >= PORT_DELAY + 1 && $rose(
      sticky[STICKY_FRAME]
  ) |-> $past(
      frame_error, PORT_DELAY + 1
  ))
  else $error("filter registers: FRAME_ERROR set without a framing error");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && past_count_q != '0 |-> ($past(
      sticky
  ) & ~sticky & ~cleared_by_write) == '0)
  else $error("filter registers: a sticky bit cleared without a write of one");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && past_count_q != '0 |-> irq == $past(
      (sticky & irq_mask) != '0
  ))
  else $error("filter registers: irq does not follow the masked sticky bits");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && past_count_q != '0 |-> idle == $past(
      !holding && judge_empty && output_empty
  ))
  else $error("filter registers: IDLE does not follow the units a clock back");

  // Unknown values
  assert property (@(posedge clk) rst_n |-> !$isunknown(
      {prdata, pready, pslverr, irq, control_bits, sticky, idle}
  ))
  else $error("filter registers: an output or register is unknown out of reset");

  assert property (@(posedge clk) rst_n |-> !$isunknown(
      {psel, record_in, frame_error, dropped, crosstalk, vetoed, order_error, record_out}
  ))
  else $error("filter registers: psel or a count strobe is unknown");

  assert property (@(posedge clk) rst_n |-> !$isunknown({holding, busy, judge_empty, output_empty}))
  else $error("filter registers: a status input is unknown");

  assert property (@(posedge clk) rst_n && psel |-> !$isunknown({penable, pwrite, paddr}))
  else $error("filter registers: APB control or address unknown in a transfer");

  assert property (@(posedge clk) rst_n && psel && pwrite |-> !$isunknown({pwdata, pstrb}))
  else $error("filter registers: APB write data or strobes unknown in a write");

  assert property (@(posedge clk) rst_n && (crosstalk || vetoed) |-> !$isunknown(channel))
  else $error("filter registers: channel unknown with a channel strobe");

  // Cases worth reaching
  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && ready_now && write_pending && setting_pending && busy && !enable);

  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && 32'(past_count_q) >= 2
      && crosstalk_delay_q[1] && crosstalk_full[channel_delay_q[1]]);

  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && 32'(past_count_q) >= 2
      && vetoed_delay_q[1] && vetoed_full[channel_delay_q[1]]);

  cover property (@(posedge clk) disable iff (!rst_n) rst_n && (sticky_set & sticky_clear) != '0);

endmodule

bind slk_filter_registers slk_filter_registers_checker #(
    .CHANNEL_COUNT_W(CHANNEL_COUNT_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .enable(enable_q),
    .irq_mask(irq_mask_q),
    .sticky(sticky_q),
    .sticky_set(sticky_set),
    .sticky_clear(sticky_clear),
    .idle(idle_q),
    .settings(settings_q),
    .neighbors(neighbors_q),
    .holding(status.holding),
    .busy(status.busy),
    .judge_empty(status.judge_empty),
    .output_empty(status.output_empty),
    .record_in(count.record_in),
    .frame_error(count.frame_error),
    .dropped(count.dropped),
    .crosstalk(count.crosstalk),
    .vetoed(count.vetoed),
    .order_error(count.order_error),
    .channel(count.channel),
    .record_out(count.record_out),
    .increment(increment),
    .low(u_counters.low_q),
    .carry(u_counters.carry_q),
    .high(u_counters.high_q),
    .crosstalk_counts(u_counters.crosstalk_q),
    .vetoed_counts(u_counters.vetoed_q),
    .ready_now(ready_now),
    .write_pending(write_q),
    .setting_pending(setting_q)
);
