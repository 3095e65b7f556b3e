// Histogram unit testbench

`timescale 1ns / 1ps

module slk_analyzer_histogram_tb;

  localparam int unsigned BUILDS = 4;
  localparam int unsigned RESET_CLOCKS = 4;
  localparam longint unsigned WATCHDOG_CLOCKS = 200000;

  logic clk;
  logic rst_n;
  int unsigned seed;
  logic [BUILDS-1:0] done;
  int unsigned errors[BUILDS];

  // Clock of 2 ns
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Multiplicity and Rossi sizes at full width
  slk_analyzer_histogram_harness #(
      .BINS(256),
      .VALUE_WIDTH(32),
      .NAME("bins 256 x 32")
  ) u_multiplicity (
      .clk(clk),
      .rst_n(rst_n),
      .seed(seed * BUILDS),
      .done(done[0]),
      .errors(errors[0])
  );

  slk_analyzer_histogram_harness #(
      .BINS(512),
      .VALUE_WIDTH(32),
      .NAME("bins 512 x 32")
  ) u_rossi (
      .clk(clk),
      .rst_n(rst_n),
      .seed(seed * BUILDS + 1),
      .done(done[1]),
      .errors(errors[1])
  );

  // Narrow bins that saturate within the run
  slk_analyzer_histogram_harness #(
      .BINS(256),
      .VALUE_WIDTH(4),
      .EXPECT_SATURATION(1'b1),
      .NAME("bins 256 x 4")
  ) u_multiplicity_narrow (
      .clk(clk),
      .rst_n(rst_n),
      .seed(seed * BUILDS + 2),
      .done(done[2]),
      .errors(errors[2])
  );

  slk_analyzer_histogram_harness #(
      .BINS(512),
      .VALUE_WIDTH(4),
      .EXPECT_SATURATION(1'b1),
      .NAME("bins 512 x 4")
  ) u_rossi_narrow (
      .clk(clk),
      .rst_n(rst_n),
      .seed(seed * BUILDS + 3),
      .done(done[3]),
      .errors(errors[3])
  );

  initial begin
    longint unsigned clocks;
    int unsigned total;

    // Seed the stimulus
    seed = 1;
    if ($value$plusargs("seed=%d", seed)) begin
      $display("slk_analyzer_histogram_tb: seed %0d", seed);
    end

    // Hold reset
    rst_n = 1'b0;
    repeat (RESET_CLOCKS) @(negedge clk);
    rst_n  = 1'b1;

    // Wait for every build, within the cycle watchdog
    clocks = 0;
    while (done != '1 && clocks < WATCHDOG_CLOCKS) begin
      @(negedge clk);
      clocks++;
    end

    total = 0;
    for (int build = 0; build < BUILDS; build++) total += errors[build];
    if (done != '1) begin
      $display("FAIL slk_analyzer_histogram_tb: watchdog after %0d clocks, done %b", clocks, done);
      $fatal(1, "slk_analyzer_histogram_tb watchdog");
    end else if (total != 0) begin
      $display("FAIL slk_analyzer_histogram_tb: %0d errors", total);
      $fatal(1, "slk_analyzer_histogram_tb failed");
    end else begin
      $display("PASS slk_analyzer_histogram_tb: %0d clocks", clocks);
      $finish;
    end
  end

endmodule
