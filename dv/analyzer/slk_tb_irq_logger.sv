// Log of the analyzer's interrupt line

module slk_tb_irq_logger (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [63:0] clock_index,
    input  logic        irq,
    output int          change_count,
    output int          error_count
);

  localparam int MAX_MESSAGES = 50;

  int    log_file;
  string out_dir;
  logic  started;
  logic  previous_rst_n;
  logic  level;

  task automatic fail(input string text);
    error_count++;
    if (error_count <= MAX_MESSAGES) $display("ERROR t=%0d irq: %s", clock_index, text);
  endtask

  initial begin
    change_count = 0;
    error_count = 0;
    started = 1'b0;
    previous_rst_n = 1'b0;
    level = 1'b0;
    if (!$value$plusargs("out=%s", out_dir) && !$value$plusargs("case=%s", out_dir)) out_dir = ".";
    log_file = $fopen({out_dir, "/irq.txt"}, "w");
    if (log_file == 0) begin
      $display("ERROR cannot write %s/irq.txt", out_dir);
      error_count++;
    end
  end

  // The level in clock t is sampled at the edge that ends it
  always @(posedge clk) begin
    previous_rst_n <= rst_n;
    if (!rst_n) begin
      if (irq !== 1'b0) fail($sformatf("irq %b while rst_n is low", irq));
      level <= 1'b0;
      if (started && previous_rst_n && log_file != 0) $fdisplay(log_file, "RESET");
    end else begin
      started <= 1'b1;
      if ($isunknown(irq)) begin
        fail("irq unknown");
      end else if (irq != level) begin
        level <= irq;
        change_count <= change_count + 1;
        if (log_file != 0) $fdisplay(log_file, "%0d %0d", clock_index, irq);
      end
    end
  end

  task automatic close_log();
    if (log_file != 0) $fclose(log_file);
    log_file = 0;
  endtask

endmodule
