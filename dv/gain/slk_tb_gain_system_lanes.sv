// ADC lanes with the pulses scaled by the live gain codes

module slk_tb_gain_system_lanes #(
    parameter int unsigned NUM_CHANNELS = 16,
    parameter int unsigned MAX_LINES = 1 << 18,
    parameter int unsigned CODE_W = 16,
    parameter int unsigned CODE_CENTER = 32768,
    parameter real CODES_PER_DOUBLING = 512.0,
    parameter real PULSE_STEPS = 4.0
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic [                   63:0] clock_index,
    input  logic [NUM_CHANNELS*CODE_W-1:0] gain_code,
    output logic [    14*NUM_CHANNELS-1:0] adc_data,
    output logic [       NUM_CHANNELS-1:0] adc_valid,
    output logic [       NUM_CHANNELS-1:0] adc_over_range,
    output int                             line_count,
    output int                             error_count
);

  localparam int unsigned WORDS = MAX_LINES * NUM_CHANNELS;
  localparam int SAMPLE_MAX = 16383;
  localparam int unsigned WORD_W = 16;

  logic            [      15:0] base         [       WORDS];
  logic            [      15:0] pulse        [       WORDS];
  string                        case_dir;
  int                           pulse_lines;
  int                           line_index;
  logic                         past_end;
  logic            [      15:0] word;
  real                          gain;
  real                          level;
  int                           sample;

  // Log of the driven input
  int                           log_file;
  string                        out_dir;
  string                        write_error;
  logic                         logged_any;
  logic            [      63:0] logged_index;
  logic            [CODE_W-1:0] logged_code  [NUM_CHANNELS];
  logic            [WORD_W-1:0] driven_word;
  longint unsigned              driven_lines;
  longint unsigned              word_sum     [NUM_CHANNELS];
  longint unsigned              weighted_sum [NUM_CHANNELS];

  function automatic int hex_digit(input byte character);
    int code;
    code = int'(character);
    if (code >= "0" && code <= "9") return code - "0";
    if (code >= "a" && code <= "f") return code - "a" + 10;
    if (code >= "A" && code <= "F") return code - "A" + 10;
    return -1;
  endfunction

  function automatic real code_gain(input logic [CODE_W-1:0] code);
    return 2.0 ** ((real'(code) - real'(CODE_CENTER)) / CODES_PER_DOUBLING);
  endfunction

  // Read a file of NUM_CHANNELS words of four hex digits per line, into base or pulse
  task automatic load(input string path, input bit pulses, output int lines);
    int    descriptor;
    string line;
    int    words;
    int    digits;
    int    digit;
    int    value;
    bit    bad;
    byte   character;

    lines = 0;
    descriptor = $fopen(path, "r");
    if (descriptor == 0) begin
      $display("ERROR cannot open %s", path);
      error_count++;
      return;
    end
    while (!$feof(
        descriptor
    ) && error_count == 0) begin
      line = "";
      if ($fgets(line, descriptor) == 0) break;
      words = 0;
      digits = 0;
      value = 0;
      bad = 0;
      for (int index = 0; index <= line.len(); index++) begin
        character = index < line.len() ? line[index] : " ";
        if (character == " " || character == "\t" || character == "\n" || character == 8'd13) begin
          if (digits == 4 && words < NUM_CHANNELS && lines < MAX_LINES) begin
            if (pulses) pulse[lines*NUM_CHANNELS+words] = 16'(value);
            else base[lines*NUM_CHANNELS+words] = 16'(value);
          end
          if (digits != 0) begin
            bad = bad || digits != 4;
            words++;
          end
          digits = 0;
          value  = 0;
        end else begin
          digit = hex_digit(character);
          bad   = bad || digit < 0;
          value = value * 16 + (digit < 0 ? 0 : digit);
          digits++;
        end
      end
      if (words == 0 && !bad) continue;
      if (bad || words != NUM_CHANNELS) begin
        $display("ERROR %s:%0d: expected %0d words of four hex digits", path, lines + 1,
                 NUM_CHANNELS);
        error_count++;
      end else if (lines >= MAX_LINES) begin
        $display("ERROR %s: more than %0d lines", path, MAX_LINES);
        error_count++;
      end else begin
        lines++;
      end
    end
    $fclose(descriptor);
    $display("[tb] %0d lines read from %s", lines, path);
  endtask

  initial begin
    line_count   = 0;
    pulse_lines  = 0;
    error_count  = 0;
    logged_any   = 1'b0;
    logged_index = '0;
    driven_lines = 0;
    for (int lane = 0; lane < NUM_CHANNELS; lane++) begin
      logged_code[lane] = '0;
      word_sum[lane] = 0;
      weighted_sum[lane] = 0;
    end
    if (!$value$plusargs("case=%s", case_dir)) case_dir = ".";
    if (!$value$plusargs("out=%s", out_dir)) out_dir = case_dir;
    log_file = $fopen({out_dir, "/lanes.txt"}, "w");
    if (log_file == 0) begin
      $display("ERROR cannot write %s/lanes.txt", out_dir);
      error_count++;
    end
    load({case_dir, "/stim.hex"}, 1'b0, line_count);
    load({case_dir, "/pulse.hex"}, 1'b1, pulse_lines);
    if (error_count == 0 && (line_count == 0 || pulse_lines != line_count)) begin
      $display("ERROR stim.hex has %0d lines and pulse.hex %0d", line_count, pulse_lines);
      error_count++;
    end
  end

  // Drive line t: the baseline and noise as stored, plus the pulse times the gain of the
  // channel's code in the same clock. Past the end the last baseline holds as valid samples.
  always @(clock_index or rst_n or line_count or gain_code) begin
    past_end = line_count == 0 || clock_index >= 64'(line_count);
    if (!rst_n) line_index = 0;
    else if (past_end) line_index = line_count > 0 ? line_count - 1 : 0;
    else line_index = int'(clock_index);
    for (int lane = 0; lane < NUM_CHANNELS; lane++) begin
      word  = line_count == 0 ? 16'h0 : base[line_index*NUM_CHANNELS+lane];
      gain  = code_gain(gain_code[lane*CODE_W+:CODE_W]);
      level = real'(word[13:0]);
      if (rst_n && !past_end && line_count != 0) begin
        level = level + real'(pulse[line_index*NUM_CHANNELS+lane]) / PULSE_STEPS * gain;
      end
      sample = level > real'(SAMPLE_MAX) ? SAMPLE_MAX : int'(level);
      adc_data[14*lane+:14] = 14'(sample);
      adc_valid[lane] = word[15] || (rst_n && past_end);
      adc_over_range[lane] = (word[14] || level > real'(SAMPLE_MAX) + 0.5) && !(rst_n && past_end);
    end
  end

  // Log each stimulus line as driven, between edges where nothing moves. A gain line gives
  // the line from which a lane's code holds, with the exact bits of its gain, so the model
  // can rebuild the samples, and the sums let it prove that it did.
  always @(negedge clk) begin
    if (rst_n && line_count != 0 && clock_index < 64'(line_count) &&
        (!logged_any || clock_index != logged_index)) begin
      if (logged_any && clock_index < logged_index && log_file != 0) $fdisplay(log_file, "RESTART");
      for (int lane = 0; lane < NUM_CHANNELS; lane++) begin
        if (!logged_any || gain_code[lane*CODE_W+:CODE_W] != logged_code[lane]) begin
          logged_code[lane] = gain_code[lane*CODE_W+:CODE_W];
          if (log_file != 0) begin
            $fdisplay(log_file, "G %0d %0d %04h %016h", clock_index, lane, logged_code[lane],
                      $realtobits(code_gain(logged_code[lane])));
          end
        end
        driven_word = {adc_valid[lane], adc_over_range[lane], adc_data[14*lane+:14]};
        word_sum[lane] += 64'(driven_word);
        weighted_sum[lane] += 64'(driven_word) * (clock_index + 1);
      end
      logged_any   = 1'b1;
      logged_index = clock_index;
      driven_lines++;
    end
  end

  // Write the sums and close the log, reporting a write that failed on the way
  task automatic close_log();
    if (log_file != 0) begin
      for (int lane = 0; lane < NUM_CHANNELS; lane++) begin
        $fdisplay(log_file, "S %0d %0d %016h %016h", lane, driven_lines, word_sum[lane],
                  weighted_sum[lane]);
      end
      $fflush(log_file);
      if ($ferror(log_file, write_error) != 0)
        $display("ERROR writing %s/lanes.txt: %s", out_dir, write_error);
      $fclose(log_file);
    end
    log_file = 0;
  endtask

endmodule
