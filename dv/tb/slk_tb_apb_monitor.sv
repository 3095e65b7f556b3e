// APB protocol assertions at the block's ports

module slk_tb_apb_monitor #(
    parameter logic [15:0] LONG_ACCESS_LOW = 16'h0000,
    parameter logic [15:0] LONG_ACCESS_HIGH = 16'h0000,
    parameter bit RESET_DATA_ZERO = 1'b1
) (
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
  logic long_access;

  assign setup = psel && !penable;
  assign access = psel && penable;

  // Both compares are constant for the default, empty range
  // verilator lint_off UNSIGNED
  assign long_access = paddr >= LONG_ACCESS_LOW && paddr < LONG_ACCESS_HIGH;
  // verilator lint_on UNSIGNED

  // Slave outputs in reset
  reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr && (!RESET_DATA_ZERO || prdata == '0))
  else $error("apb: pready, pslverr or prdata set while rst_n is low");

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled, and an attempt that
  // looks back needs the clocks it reads out of reset.

  // Ready and error only in the access phase
  ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pready |-> access)
  else $error("apb: pready outside an access phase");

  error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pslverr |-> pready)
  else $error("apb: pslverr without pready");

  // Exactly two wait states, or four in the slow address range
  two_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && setup && !long_access |=> !pready ##1 !pready ##1 pready)
  else $error("apb: pready not in the third access clock");

  four_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && setup && long_access |=> !pready [* 4] ##1 pready)
  else $error("apb: pready not in the fifth access clock");

  known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !$isunknown(
      pready
  ) && !$isunknown(
      pslverr
  ))
  else $error("apb: pready or pslverr unknown");

  known_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pready && !pwrite |-> !$isunknown(
      prdata
  ))
  else $error("apb: read data unknown");

  // Master side, for the bus-functional model
  stable_request :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && psel && !pready |=> psel && $stable(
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
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && setup |=> access)
  else $error("apb: setup phase not followed by the access phase");

  // Cover points
  cover_read :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && pready && !pwrite && !pslverr);
  cover_write :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && pready && pwrite && !pslverr);
  cover_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && pready && !pwrite && pslverr);
  cover_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && pready && pwrite && pslverr);
  cover_partial_strobe :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && pready && pwrite && pstrb != 4'hF);
  cover_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && pready ##1 setup);
  cover_access_at_clock_zero :
  cover property (@(posedge clk) !rst_n ##1 rst_n && setup);

  // Cover counts for the end of the run
  int   reads;
  int   writes;
  int   read_errors;
  int   write_errors;
  int   partial_strobes;
  int   back_to_back;
  int   clock_zero_accesses;
  logic previous_ready;
  logic previous_rst_n;

  initial begin
    reads = 0;
    writes = 0;
    read_errors = 0;
    write_errors = 0;
    partial_strobes = 0;
    back_to_back = 0;
    clock_zero_accesses = 0;
    previous_ready = 1'b0;
    previous_rst_n = 1'b0;
  end

  always @(posedge clk) begin
    previous_ready <= rst_n && pready;
    previous_rst_n <= rst_n;
    if (rst_n) begin
      if (pready && !pwrite && !pslverr) reads <= reads + 1;
      if (pready && pwrite && !pslverr) writes <= writes + 1;
      if (pready && !pwrite && pslverr) read_errors <= read_errors + 1;
      if (pready && pwrite && pslverr) write_errors <= write_errors + 1;
      if (pready && pwrite && pstrb != 4'hF) partial_strobes <= partial_strobes + 1;
      if (previous_ready && setup) back_to_back <= back_to_back + 1;
      if (!previous_rst_n && setup) clock_zero_accesses <= clock_zero_accesses + 1;
    end
  end

  final begin
    $display("[tb] cover apb: %0d reads, %0d writes, %0d read errors, %0d write errors", reads,
             writes, read_errors, write_errors);
    $display("[tb] cover apb: %0d partial strobes, %0d back-to-back, %0d in clock 0",
             partial_strobes, back_to_back, clock_zero_accesses);
  end

endmodule
