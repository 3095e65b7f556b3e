// Threshold table checker

module slk_threshold_table_checker
  import slk_pkg::*;
#(
    parameter int unsigned NUM_MACROS = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        swap,
    input logic                        request,
    input logic                        write,
    input logic [THRESHOLD_ADDR_W-1:0] address,
    input logic                        lookup,
    input logic [THRESHOLD_ADDR_W-1:0] lookup_address,
    input logic [                31:0] write_data,
    input logic [      NUM_MACROS-1:0] macro_enable,
    input logic [                31:0] lookup_data,
    input logic                        active_bank,
    input logic                        bank_valid,
    input logic [                31:0] read_data,
    input logic                        host_active_bank,
    input logic                        host_bank_valid
);

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled, and an attempt that
  // looks back needs the clocks it reads out of reset.

  // Keep the macros away from unknown controls
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !$isunknown(
      {request, lookup, swap}
  ))
  else $error("threshold table: unknown request, lookup or swap");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && request |-> !$isunknown(
      {write, address}
  ))
  else $error("threshold table: host request with unknown write or address");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && lookup |-> !$isunknown(
      lookup_address
  ))
  else $error("threshold table: lookup with unknown address");

  // One macro per user
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> $countones(
      macro_enable
  ) == int'(lookup) + int'(request))
  else
    $error(
        "threshold table: macro enables %b for lookup %b and host %b", macro_enable, lookup, request
    );

  // Bank state
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && swap |=> active_bank != $past(
      active_bank
  ))
  else $error("threshold table: swap did not flip the active bank");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !swap |=> active_bank == $past(
      active_bank
  ))
  else $error("threshold table: active bank changed without a swap");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && bank_valid |=> bank_valid)
  else $error("threshold table: bank valid dropped");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> host_active_bank == active_bank && host_bank_valid == bank_valid)
  else $error("threshold table: host sees a different bank state");

  // Shadow copy of every word written through the host port
  localparam int unsigned WORDS = 1 << THRESHOLD_ADDR_W;

  logic [31:0] shadow         [2][WORDS];
  logic        shadow_valid   [2][WORDS];
  logic        host_read_q;
  logic        lookup_q;
  logic        host_known_q;
  logic        lookup_known_q;
  logic [31:0] host_word_q;
  logic [31:0] lookup_word_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < 2; bank++) begin
        for (int word = 0; word < WORDS; word++) begin
          shadow_valid[bank][word] <= 1'b0;
        end
      end
      host_read_q <= 1'b0;
      lookup_q <= 1'b0;
    end else begin
      if (request && write) begin
        shadow[!active_bank][address] <= write_data;
        shadow_valid[!active_bank][address] <= 1'b1;
      end
      host_read_q <= request && !write;
      lookup_q <= lookup;
    end
    host_known_q <= shadow_valid[!active_bank][address];
    host_word_q <= shadow[!active_bank][address];
    lookup_known_q <= shadow_valid[active_bank][lookup_address];
    lookup_word_q <= shadow[active_bank][lookup_address];
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && host_read_q && host_known_q |-> read_data == host_word_q)
  else $error("threshold table: host read %h, word written was %h", read_data, host_word_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && lookup_q && lookup_known_q |-> lookup_data == lookup_word_q)
  else $error("threshold table: lookup read %h, word written was %h", lookup_data, lookup_word_q);

endmodule

bind slk_threshold_table slk_threshold_table_checker #(
    .NUM_MACROS(NUM_MACROS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .swap(thresholds.swap),
    .request(thresholds.request),
    .write(thresholds.write),
    .address(thresholds.address),
    .lookup(lookup),
    .lookup_address(lookup_address),
    .write_data(thresholds.write_data),
    .macro_enable(macro_enable),
    .lookup_data(lookup_data),
    .active_bank(active_bank_q),
    .bank_valid(bank_valid_q),
    .read_data(thresholds.read_data),
    .host_active_bank(thresholds.active_bank),
    .host_bank_valid(thresholds.bank_valid)
);
