// RAM and synchronizer wrapper testbench

`timescale 1ns / 1ps

module slk_ram_tb;

  localparam int unsigned OPERATIONS = 20000;
  localparam int unsigned REPORT_EVERY = 5000;
  localparam int unsigned ERROR_LIMIT = 10;

  localparam int unsigned SP_DEPTH = 256;
  localparam int unsigned SP_WIDTH = 32;
  localparam int unsigned SP_ADDRESS_W = $clog2(SP_DEPTH);
  localparam int unsigned SMALL_DEPTH = 100;
  localparam int unsigned SMALL_ADDRESS_W = $clog2(SMALL_DEPTH);
  localparam int unsigned RF_DEPTH = 128;
  localparam int unsigned RF_WIDTH = 256;
  localparam int unsigned RF_ADDRESS_W = $clog2(RF_DEPTH);
  localparam int unsigned NARROW_DEPTH = 64;
  localparam int unsigned NARROW_WIDTH = 128;
  localparam int unsigned NARROW_ADDRESS_W = $clog2(NARROW_DEPTH);
  localparam int unsigned SYNC_WIDTH = 4;
  localparam int unsigned SYNC_STAGES = 3;
  localparam int unsigned RESET_CLOCKS = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Stimulus generator, alike on every simulator
  logic [31:0] random_state = 32'h1;
  int unsigned error_count = 0;
  int unsigned check_count = 0;

  function automatic logic [31:0] next_random();
    logic [31:0] state;
    state = random_state;
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    random_state = state;
    return state;
  endfunction

  function automatic logic [RF_WIDTH-1:0] random_wide();
    logic [RF_WIDTH-1:0] value;
    for (int word = 0; word < RF_WIDTH / 32; word++) begin
      value[word*32+:32] = next_random();
    end
    return value;
  endfunction

  task automatic report_error(input string what, input logic [RF_WIDTH-1:0] seen,
                              input logic [RF_WIDTH-1:0] expected);
    error_count++;
    if (error_count <= ERROR_LIMIT) begin
      $display("ERROR: %0t %s read %h, expected %h", $time, what, seen, expected);
    end
  endtask

  // Single-port, full size
  logic                    sp_enable;
  logic                    sp_write;
  logic [SP_ADDRESS_W-1:0] sp_address;
  logic [    SP_WIDTH-1:0] sp_write_data;
  logic [    SP_WIDTH-1:0] sp_read_data;

  slk_ram_sp #(
      .DEPTH(SP_DEPTH),
      .WIDTH(SP_WIDTH)
  ) u_sp (
      .clk(clk),
      .enable(sp_enable),
      .write(sp_write),
      .address(sp_address),
      .write_data(sp_write_data),
      .read_data(sp_read_data)
  );

  // Single-port, partial depth
  logic                       small_enable;
  logic                       small_write;
  logic [SMALL_ADDRESS_W-1:0] small_address;
  logic [       SP_WIDTH-1:0] small_write_data;
  logic [       SP_WIDTH-1:0] small_read_data;

  slk_ram_sp #(
      .DEPTH(SMALL_DEPTH),
      .WIDTH(SP_WIDTH)
  ) u_small (
      .clk(clk),
      .enable(small_enable),
      .write(small_write),
      .address(small_address),
      .write_data(small_write_data),
      .read_data(small_read_data)
  );

  // One-read one-write, four macros
  logic                    rf_read_enable;
  logic [RF_ADDRESS_W-1:0] rf_read_address;
  logic [    RF_WIDTH-1:0] rf_read_data;
  logic                    rf_write_enable;
  logic [RF_ADDRESS_W-1:0] rf_write_address;
  logic [    RF_WIDTH-1:0] rf_write_data;

  slk_ram_1r1w #(
      .DEPTH(RF_DEPTH),
      .WIDTH(RF_WIDTH)
  ) u_rf (
      .clk(clk),
      .read_enable(rf_read_enable),
      .read_address(rf_read_address),
      .read_data(rf_read_data),
      .write_enable(rf_write_enable),
      .write_address(rf_write_address),
      .write_data(rf_write_data)
  );

  // One-read one-write, two macros at partial depth
  logic                        narrow_read_enable;
  logic [NARROW_ADDRESS_W-1:0] narrow_read_address;
  logic [    NARROW_WIDTH-1:0] narrow_read_data;
  logic                        narrow_write_enable;
  logic [NARROW_ADDRESS_W-1:0] narrow_write_address;
  logic [    NARROW_WIDTH-1:0] narrow_write_data;

  slk_ram_1r1w #(
      .DEPTH(NARROW_DEPTH),
      .WIDTH(NARROW_WIDTH)
  ) u_narrow (
      .clk(clk),
      .read_enable(narrow_read_enable),
      .read_address(narrow_read_address),
      .read_data(narrow_read_data),
      .write_enable(narrow_write_enable),
      .write_address(narrow_write_address),
      .write_data(narrow_write_data)
  );

  // Synchronizer
  logic [SYNC_WIDTH-1:0] sync_in;
  logic [SYNC_WIDTH-1:0] sync_out;

  slk_sync #(
      .WIDTH (SYNC_WIDTH),
      .STAGES(SYNC_STAGES)
  ) u_sync (
      .clk(clk),
      .rst_n(rst_n),
      .async_in(sync_in),
      .sync_out(sync_out)
  );

  // Reference memories
  logic        [    SP_WIDTH-1:0] sp_model            [    SP_DEPTH];
  logic                           sp_written          [    SP_DEPTH];
  logic        [    SP_WIDTH-1:0] small_model         [ SMALL_DEPTH];
  logic                           small_written       [ SMALL_DEPTH];
  logic        [    RF_WIDTH-1:0] rf_model            [    RF_DEPTH];
  logic                           rf_written          [    RF_DEPTH];
  logic        [NARROW_WIDTH-1:0] narrow_model        [NARROW_DEPTH];
  logic                           narrow_written      [NARROW_DEPTH];
  logic        [  SYNC_WIDTH-1:0] sync_history        [ SYNC_STAGES];

  logic                           sp_expect_valid;
  logic        [    SP_WIDTH-1:0] sp_expect;
  logic                           small_expect_valid;
  logic        [    SP_WIDTH-1:0] small_expect;
  logic                           rf_expect_valid;
  logic        [    RF_WIDTH-1:0] rf_expect;
  logic                           narrow_expect_valid;
  logic        [NARROW_WIDTH-1:0] narrow_expect;
  int unsigned                    sync_age;

  // Issue one random single-port operation
  task automatic drive_sp();
    logic [31:0] choice;
    choice = next_random();
    sp_enable = choice[1:0] != 2'd0;
    sp_write = choice[2];
    sp_address = SP_ADDRESS_W'(next_random());
    sp_write_data = next_random();
    sp_expect_valid = 1'b0;
    if (sp_enable && sp_write) begin
      sp_model[sp_address]   = sp_write_data;
      sp_written[sp_address] = 1'b1;
    end else if (sp_enable) begin
      sp_expect_valid = sp_written[sp_address];
      sp_expect = sp_model[sp_address];
    end
  endtask

  task automatic drive_small();
    logic [31:0] choice;
    choice = next_random();
    small_enable = choice[1:0] != 2'd0;
    small_write = choice[2];
    small_address = SMALL_ADDRESS_W'(next_random() % SMALL_DEPTH);
    small_write_data = next_random();
    small_expect_valid = 1'b0;
    if (small_enable && small_write) begin
      small_model[small_address]   = small_write_data;
      small_written[small_address] = 1'b1;
    end else if (small_enable) begin
      small_expect_valid = small_written[small_address];
      small_expect = small_model[small_address];
    end
  endtask

  // Issue one random read and write, never to the same word
  task automatic drive_rf();
    logic [31:0] choice;
    choice = next_random();
    rf_read_enable = choice[0] | choice[1];
    rf_write_enable = choice[2] | choice[3];
    rf_read_address = RF_ADDRESS_W'(next_random());
    rf_write_address = RF_ADDRESS_W'(next_random());
    if (rf_read_address == rf_write_address) begin
      rf_write_address = rf_read_address + 1'b1;
    end
    rf_write_data = random_wide();
    rf_expect_valid = rf_read_enable && rf_written[rf_read_address];
    rf_expect = rf_model[rf_read_address];
    if (rf_write_enable) begin
      rf_model[rf_write_address]   = rf_write_data;
      rf_written[rf_write_address] = 1'b1;
    end
  endtask

  task automatic drive_narrow();
    logic [31:0] choice;
    choice = next_random();
    narrow_read_enable = choice[0] | choice[1];
    narrow_write_enable = choice[2] | choice[3];
    narrow_read_address = NARROW_ADDRESS_W'(next_random());
    narrow_write_address = NARROW_ADDRESS_W'(next_random());
    if (narrow_read_address == narrow_write_address) begin
      narrow_write_address = narrow_read_address + 1'b1;
    end
    narrow_write_data = NARROW_WIDTH'(random_wide());
    narrow_expect_valid = narrow_read_enable && narrow_written[narrow_read_address];
    narrow_expect = narrow_model[narrow_read_address];
    if (narrow_write_enable) begin
      narrow_model[narrow_write_address]   = narrow_write_data;
      narrow_written[narrow_write_address] = 1'b1;
    end
  endtask

  // Check the reads issued one clock earlier
  task automatic check_reads();
    if (sp_expect_valid) begin
      check_count++;
      if (sp_read_data !== sp_expect)
        report_error("u_sp", RF_WIDTH'(sp_read_data), RF_WIDTH'(sp_expect));
    end
    if (small_expect_valid) begin
      check_count++;
      if (small_read_data !== small_expect) begin
        report_error("u_small", RF_WIDTH'(small_read_data), RF_WIDTH'(small_expect));
      end
    end
    if (rf_expect_valid) begin
      check_count++;
      if (rf_read_data !== rf_expect) report_error("u_rf", rf_read_data, rf_expect);
    end
    if (narrow_expect_valid) begin
      check_count++;
      if (narrow_read_data !== narrow_expect) begin
        report_error("u_narrow", RF_WIDTH'(narrow_read_data), RF_WIDTH'(narrow_expect));
      end
    end
  endtask

  // Check the synchronizer delay and reset value
  task automatic check_sync();
    logic [SYNC_WIDTH-1:0] expected;
    expected = sync_age >= SYNC_STAGES ? sync_history[SYNC_STAGES-1] : '0;
    check_count++;
    if (sync_out !== expected) report_error("u_sync", RF_WIDTH'(sync_out), RF_WIDTH'(expected));
    for (int stage = SYNC_STAGES - 1; stage > 0; stage--) begin
      sync_history[stage] = sync_history[stage-1];
    end
    sync_in = SYNC_WIDTH'(next_random());
    sync_history[0] = sync_in;
    if (rst_n) sync_age++;
  endtask

  initial begin
    int unsigned seed;

    // Seed the stimulus
    seed = 1;
    if ($value$plusargs("seed=%d", seed)) begin
      $display("slk_ram_tb: seed %0d", seed);
    end
    random_state = seed == 0 ? 32'h1 : 32'(seed);
    for (int index = 0; index < 8; index++) void'(next_random());

    // Clear the reference
    for (int index = 0; index < SP_DEPTH; index++) sp_written[index] = 1'b0;
    for (int index = 0; index < SMALL_DEPTH; index++) small_written[index] = 1'b0;
    for (int index = 0; index < RF_DEPTH; index++) rf_written[index] = 1'b0;
    for (int index = 0; index < NARROW_DEPTH; index++) narrow_written[index] = 1'b0;
    sp_expect_valid = 1'b0;
    small_expect_valid = 1'b0;
    rf_expect_valid = 1'b0;
    narrow_expect_valid = 1'b0;
    sync_age = 0;
    sp_enable = 1'b0;
    small_enable = 1'b0;
    rf_read_enable = 1'b0;
    rf_write_enable = 1'b0;
    narrow_read_enable = 1'b0;
    narrow_write_enable = 1'b0;
    sync_in = '0;

    // Hold reset
    repeat (RESET_CLOCKS) @(negedge clk);
    rst_n = 1'b1;

    // Run random traffic
    for (int operation = 1; operation <= OPERATIONS; operation++) begin
      check_reads();
      check_sync();
      drive_sp();
      drive_small();
      drive_rf();
      drive_narrow();
      @(negedge clk);
      if (operation % REPORT_EVERY == 0) begin
        $display("slk_ram_tb: %0d operations, %0d checks, %0d errors", operation, check_count,
                 error_count);
      end
    end
    check_reads();

    if (error_count == 0 && check_count > 0) begin
      $display("PASS slk_ram_tb: %0d checks", check_count);
      $finish;
    end else begin
      $display("FAIL slk_ram_tb: %0d errors in %0d checks", error_count, check_count);
      $fatal(1, "slk_ram_tb failed");
    end
  end

endmodule
