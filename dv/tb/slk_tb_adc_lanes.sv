// ADC lane replay of stim.hex

module slk_tb_adc_lanes #(
    parameter int unsigned NUM_CHANNELS = 16,
    parameter int unsigned MAX_LINES = 1 << 17
) (
    input  logic                       rst_n,
    input  logic [               63:0] clock_index,
    output logic [14*NUM_CHANNELS-1:0] adc_data,
    output logic [   NUM_CHANNELS-1:0] adc_valid,
    output logic [   NUM_CHANNELS-1:0] adc_over_range,
    output int                         line_count,
    output int                         error_count
);

  localparam int unsigned WORDS = MAX_LINES * NUM_CHANNELS;

  logic  [15:0] stimulus   [WORDS];
  string        case_dir;
  int           line_index;
  logic         past_end;
  logic  [15:0] word;

  function automatic int hex_digit(input byte character);
    int code;
    code = int'(character);
    if (code >= "0" && code <= "9") return code - "0";
    if (code >= "a" && code <= "f") return code - "a" + 10;
    if (code >= "A" && code <= "F") return code - "A" + 10;
    return -1;
  endfunction

  // Read every line as NUM_CHANNELS words of four hex digits
  task automatic load_stimulus(input string path);
    int    descriptor;
    string line;
    int    words;
    int    digits;
    int    digit;
    int    value;
    bit    bad;
    byte   character;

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
          if (digits == 4 && words < NUM_CHANNELS && line_count < MAX_LINES) begin
            stimulus[line_count*NUM_CHANNELS+words] = 16'(value);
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
        $display("ERROR %s:%0d: expected %0d words of four hex digits", path, line_count + 1,
                 NUM_CHANNELS);
        error_count++;
      end else if (line_count >= MAX_LINES) begin
        $display("ERROR %s: more than %0d lines", path, MAX_LINES);
        error_count++;
      end else begin
        line_count++;
      end
    end
    $fclose(descriptor);
    if (line_count == 0 && error_count == 0) begin
      $display("ERROR %s holds no stimulus", path);
      error_count++;
    end
    $display("[tb] %0d stimulus lines read from %s", line_count, path);
  endtask

  initial begin
    line_count  = 0;
    error_count = 0;
    if (!$value$plusargs("case=%s", case_dir)) case_dir = ".";
    load_stimulus({case_dir, "/stim.hex"});
  end

  // Drive line t, or hold the last data as valid samples past the end. The
  // list leaves out the table, which is only written before the first clock.
  always @(clock_index or rst_n or line_count) begin
    past_end = line_count == 0 || clock_index >= 64'(line_count);
    if (!rst_n) line_index = 0;
    else if (past_end) line_index = line_count > 0 ? line_count - 1 : 0;
    else line_index = int'(clock_index);
    for (int lane = 0; lane < NUM_CHANNELS; lane++) begin
      word = line_count == 0 ? 16'h0 : stimulus[line_index*NUM_CHANNELS+lane];
      adc_data[14*lane+:14] = word[13:0];
      adc_valid[lane] = word[15] || (rst_n && past_end);
      adc_over_range[lane] = word[14] && !(rst_n && past_end);
    end
  end

endmodule
