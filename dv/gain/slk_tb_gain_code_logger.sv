// Log of the gain codes and strobes

module slk_tb_gain_code_logger #(
    parameter int unsigned CHANNELS = 16,
    parameter int unsigned CODE_W = 16,
    parameter logic [CODE_W-1:0] CODE_RESET = 16'h8000
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [                 63:0] clock_index,
    input  logic [CHANNELS*CODE_W-1:0] gain_code,
    input  logic [         CHANNELS-1:0] gain_strobe,
    output int                           strobe_clocks,
    output int                           strobe_count,
    output int                           error_count
);

  localparam int MAX_MESSAGES = 50;

  int                          log_file;
  string                       out_dir;
  string                       write_error;
  logic                        started;
  logic                        previous_rst_n;
  logic [CHANNELS*CODE_W-1:0] previous_code;
  logic [CHANNELS*CODE_W-1:0] reset_codes;

  task automatic fail(input string text);
    error_count++;
    if (error_count <= MAX_MESSAGES) $display("ERROR t=%0d codes: %s", clock_index, text);
  endtask

  initial begin
    strobe_clocks = 0;
    strobe_count = 0;
    error_count = 0;
    started = 1'b0;
    previous_rst_n = 1'b0;
    reset_codes = {CHANNELS{CODE_RESET}};
    previous_code = reset_codes;
    if (!$value$plusargs("out=%s", out_dir) && !$value$plusargs("case=%s", out_dir)) out_dir = ".";
    log_file = $fopen({out_dir, "/codes_log.txt"}, "w");
    if (log_file == 0) begin
      $display("ERROR cannot write %s/codes_log.txt", out_dir);
      error_count++;
    end
  end

  // Count the strobes of one clock
  function automatic int ones(input logic [CHANNELS-1:0] bits);
    int total;
    total = 0;
    for (int channel = 0; channel < CHANNELS; channel++) total += int'(bits[channel]);
    return total;
  endfunction

  // The values of clock t are sampled at the edge that ends it
  always @(posedge clk) begin
    previous_rst_n <= rst_n;
    if (!rst_n) begin
      if (gain_strobe !== '0) fail($sformatf("gain_strobe 0x%04h while rst_n is low", gain_strobe));
      if (gain_code !== reset_codes) fail("gain_code other than CODE_RESET while rst_n is low");
      previous_code <= reset_codes;
      if (started && previous_rst_n && log_file != 0) $fdisplay(log_file, "RESET");
    end else begin
      started <= 1'b1;
      previous_code <= gain_code;
      if ($isunknown(gain_strobe) || $isunknown(gain_code)) begin
        fail("gain_code or gain_strobe unknown");
      end else begin
        // Flag a code that moved without its strobe
        for (int channel = 0; channel < CHANNELS; channel++) begin
          if (!gain_strobe[channel] &&
              gain_code[channel*CODE_W+:CODE_W] != previous_code[channel*CODE_W+:CODE_W]) begin
            fail($sformatf("channel %0d code 0x%04h -> 0x%04h without its strobe", channel,
                           previous_code[channel*CODE_W+:CODE_W],
                           gain_code[channel*CODE_W+:CODE_W]));
          end
        end
        if (gain_strobe != '0) begin
          strobe_clocks <= strobe_clocks + 1;
          strobe_count <= strobe_count + ones(gain_strobe);
          if (log_file != 0) $fdisplay(log_file, "%0d %04h %064h", clock_index, gain_strobe, gain_code);
        end
      end
    end
  end

  // Close the log, reporting a write that failed on the way (a full disk)
  task automatic close_log();
    if (log_file != 0) begin
      $fflush(log_file);
      if ($ferror(log_file, write_error) != 0)
        $display("ERROR writing %s/codes_log.txt: %s", out_dir, write_error);
      $fclose(log_file);
    end
    log_file = 0;
  endtask

endmodule
