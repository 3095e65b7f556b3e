// Analyzer counter carry testbench

`timescale 1ns / 1ps

module slk_analyzer_counters_tb;
  import slk_analyzer_pkg::*;

  localparam int unsigned RESET_CLOCKS = 4;
  localparam int unsigned SETTLE_CLOCKS = 8;
  localparam longint unsigned WATCHDOG_CLOCKS = 3_000_000;

  // Past 2^32 with the largest multiplicities, so each sum carries into its high word
  localparam int unsigned COUNT_CLOCKS = 1_100_000;
  localparam logic [MULTIPLICITY_W-1:0] RA_STEP = '1;
  localparam logic [MULTIPLICITY_W-1:0] A_STEP = MULTIPLICITY_W'((1 << MULTIPLICITY_W) - 3);
  localparam int unsigned BANK_CLOCKS = 10;
  localparam int unsigned BANK_INDEX_W = 4;

  logic        clk;
  logic        rst_n;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  slk_analyzer_control_if control_bus ();
  slk_analyzer_host_if host_ra ();
  slk_analyzer_host_if host_a ();
  slk_analyzer_host_if host_rossi ();

  slk_analyzer_registers u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(3'b000),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .control(control_bus),
      .host_ra(host_ra),
      .host_a(host_a),
      .host_rossi(host_rossi)
  );

  // Drive a bank of its own, because the register block never selects an index past the last counter
  logic [COUNTER_COUNT-1:0][MULTIPLICITY_W-1:0] bank_increment;
  logic [ BANK_INDEX_W-1:0]                     bank_index;
  logic [             31:0]                     bank_low;
  logic [             31:0]                     bank_high;
  logic                                         bank_carry;

  slk_analyzer_counters #(
      .INCREMENT_W(MULTIPLICITY_W)
  ) u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .increment(bank_increment),
      .clear(1'b0),
      .read_index(bank_index),
      .read_low(bank_low),
      .read_high(bank_high),
      .read_carry(bank_carry)
  );

  longint unsigned clock_count;
  longint unsigned sum_ra;
  longint unsigned sum_a;
  int              errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (clock_count == WATCHDOG_CLOCKS) begin
      $display("FAIL counters: watchdog at clock %0d", clock_count);
      $finish;
    end
  end

  // Hold the unit inputs quiet
  always_comb begin
    control_bus.input_strobe = '0;
    control_bus.warm = 1'b0;
    control_bus.lost = 1'b0;
    control_bus.input_busy = 1'b0;
    control_bus.rossi_pair = 1'b0;
    control_bus.rossi_truncated = 1'b0;
    control_bus.rossi_done = 1'b0;
    host_ra.read_valid = 1'b0;
    host_ra.read_data = '0;
    host_ra.saturated = 1'b0;
    host_ra.idle = 1'b1;
    host_a.read_valid = 1'b0;
    host_a.read_data = '0;
    host_a.saturated = 1'b0;
    host_a.idle = 1'b1;
    host_rossi.read_valid = 1'b0;
    host_rossi.read_data = '0;
    host_rossi.saturated = 1'b0;
    host_rossi.idle = 1'b1;
  end

  // Read one word over APB
  task automatic apb_read(input logic [15:0] address, output logic [31:0] data);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= address;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    data = prdata;
    if (pslverr) begin
      $display("ERROR counters: pslverr on a read of 0x%04h", address);
      errors++;
    end
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // Read every index of the bank directly
  task automatic check_bank();
    logic [31:0] expected;
    for (int index = 0; index < (1 << BANK_INDEX_W); index++) begin
      bank_index <= BANK_INDEX_W'(index);
      @(posedge clk);
      expected = (index < COUNTER_COUNT) ? 32'(BANK_CLOCKS * (index + 1)) : '0;
      if (bank_low != expected || bank_high != '0 || bank_carry) begin
        $display("ERROR counters: bank index %0d reads 0x%08h%08h carry %0d, expected 0x%016h",
                 index, bank_high, bank_low, bank_carry, 64'(expected));
        errors++;
      end
    end
    $display("[tb] counters: bank read at all %0d indices", 1 << BANK_INDEX_W);
  endtask

  // Compare both words of one counter
  task automatic check_counter(input string name, input slk_analyzer_counter_e index,
                               input longint unsigned expected);
    logic [31:0] low;
    logic [31:0] high;
    longint unsigned seen;
    apb_read(ADDR_COUNTERS + 16'(8 * 32'(index)), low);
    apb_read(ADDR_COUNTERS + 16'(8 * 32'(index) + 4), high);
    seen = {high, low};
    $display("[tb] counters: %s reads 0x%016h, expected 0x%016h", name, seen, expected);
    if (seen != expected) begin
      $display("ERROR counters: %s reads 0x%016h, expected 0x%016h", name, seen, expected);
      errors++;
    end
  endtask

  initial begin
    clock_count = 0;
    errors = 0;
    sum_ra = 0;
    sum_a = 0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    control_bus.gate_done = 1'b0;
    control_bus.gate_result = '0;
    bank_increment = '0;
    bank_index = '0;

    // Reset
    repeat (RESET_CLOCKS) @(posedge clk);
    rst_n <= 1'b1;
    repeat (SETTLE_CLOCKS) @(posedge clk);
    check_counter("SUM_RA after reset", COUNT_SUM_RA, 0);

    // Count a different step in each counter of the bank and read past its end
    for (int index = 0; index < COUNTER_COUNT; index++) begin
      bank_increment[index] <= MULTIPLICITY_W'(index + 1);
    end
    repeat (BANK_CLOCKS) @(posedge clk);
    bank_increment <= '0;
    repeat (2) @(posedge clk);
    check_bank();

    // Report the largest results every clock
    $display("[tb] counters: %0d results of R+A %0d and A %0d", COUNT_CLOCKS, RA_STEP, A_STEP);
    control_bus.gate_result.ra <= RA_STEP;
    control_bus.gate_result.a <= A_STEP;
    control_bus.gate_done <= 1'b1;
    repeat (COUNT_CLOCKS) @(posedge clk);
    control_bus.gate_done <= 1'b0;
    sum_ra = longint'(COUNT_CLOCKS) * longint'(RA_STEP);
    sum_a = longint'(COUNT_CLOCKS) * longint'(A_STEP);

    // Read both sums once settled
    repeat (SETTLE_CLOCKS) @(posedge clk);
    check_counter("SUM_RA", COUNT_SUM_RA, sum_ra);
    check_counter("SUM_A", COUNT_SUM_A, sum_a);
    check_counter("TRIGGERS", COUNT_TRIGGERS, 0);

    if (errors == 0) $display("PASS counters");
    else $display("FAIL counters: %0d errors", errors);
    $finish;
  end

endmodule
