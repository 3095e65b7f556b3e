// APB protocol assertions at the block's ports

module slk_tb_apb_monitor (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr
);

  logic setup;
  logic access;

  assign setup  = psel && !penable;
  assign access = psel && penable;

  // Slave outputs in reset
  reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr && prdata == '0)
  else $error("apb: pready, pslverr or prdata set while rst_n is low");

  // Ready and error only in the access phase
  ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> access)
  else $error("apb: pready outside an access phase");

  error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("apb: pslverr without pready");

  // Exactly two wait states
  two_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> !pready ##1 !pready ##1 pready)
  else $error("apb: pready not in the third access clock");

  known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(pready) && !$isunknown(pslverr))
  else $error("apb: pready or pslverr unknown");

  known_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) pready && !pwrite |-> !$isunknown(prdata))
  else $error("apb: read data unknown");

  // Master side, for the bus-functional model
  stable_request :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !pready |=> psel && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("apb: request changed before pready");

  setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access)
  else $error("apb: setup phase not followed by the access phase");

  // Cover points
  cover_read :
  cover property (@(posedge clk) disable iff (!rst_n) pready && !pwrite && !pslverr);
  cover_write :
  cover property (@(posedge clk) disable iff (!rst_n) pready && pwrite && !pslverr);
  cover_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) pready && !pwrite && pslverr);
  cover_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) pready && pwrite && pslverr);
  cover_partial_strobe :
  cover property (@(posedge clk) disable iff (!rst_n) pready && pwrite && pstrb != 4'hF);
  cover_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) pready ##1 setup);
  cover_access_at_clock_zero :
  cover property (@(posedge clk) !rst_n ##1 rst_n && setup);

endmodule
