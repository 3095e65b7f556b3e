// Log of the beats the analyzer takes

module slk_tb_beat_logger (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [ 63:0] clock_index,
    input  logic         tvalid,
    input  logic         tready,
    input  logic [127:0] tdata,
    input  logic         tlast,
    output int           beat_count,
    output int           error_count
);

  localparam int MAX_MESSAGES = 50;

  int    log_file;
  string out_dir;
  logic  started;
  logic  previous_rst_n;

  task automatic fail(input string text);
    error_count++;
    if (error_count <= MAX_MESSAGES) $display("ERROR t=%0d beats: %s", clock_index, text);
  endtask

  initial begin
    beat_count = 0;
    error_count = 0;
    started = 1'b0;
    previous_rst_n = 1'b0;
    if (!$value$plusargs("out=%s", out_dir) && !$value$plusargs("case=%s", out_dir)) out_dir = ".";
    log_file = $fopen({out_dir, "/beats_log.txt"}, "w");
    if (log_file == 0) begin
      $display("ERROR cannot write %s/beats_log.txt", out_dir);
      error_count++;
    end
  end

  always @(posedge clk) begin
    previous_rst_n <= rst_n;
    if (!rst_n) begin
      if (tvalid === 1'b1 && tready === 1'b1) fail("beat transferred while rst_n is low");

      // Mark a commanded reset
      if (started && previous_rst_n && log_file != 0) $fdisplay(log_file, "RESET");
    end else begin
      started <= 1'b1;
      if ($isunknown(tvalid) || $isunknown(tready)) fail("tvalid or tready unknown");
      if (tvalid === 1'b1 && tready === 1'b1) begin
        if ($isunknown(tdata) || $isunknown(tlast)) fail("unknown bits in a transferred beat");
        beat_count <= beat_count + 1;
        if (log_file != 0) $fdisplay(log_file, "%0d %0d %032h", clock_index, tlast, tdata);
      end
    end
  end

  task automatic close_log();
    if (log_file != 0) $fclose(log_file);
    log_file = 0;
  endtask

endmodule
