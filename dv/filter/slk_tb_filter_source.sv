// AXI4-Stream record source of the filter testbench

// Depth of the beat store
`ifndef SLK_TB_FILTER_BEATS
`define SLK_TB_FILTER_BEATS (1 << 15)
`endif

module slk_tb_filter_source #(
    parameter int unsigned MAX_BEATS = `SLK_TB_FILTER_BEATS,
    parameter int unsigned MAX_SEGMENTS = 64,
    parameter logic [31:0] SEED_MASK = 32'h0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [ 63:0] clock_index,
    output logic         tvalid,
    input  logic         tready,
    output logic [127:0] tdata,
    output logic         tlast,
    output logic         idle,
    output int           beat_count,
    output int           gap_count,
    output int           stall_clocks,
    output int           file_errors,
    output int           error_count
);

  localparam int MAX_MESSAGES = 50;

  longint         beat_clock     [       MAX_BEATS];
  logic           beat_last      [       MAX_BEATS];
  logic   [127:0] beat_data      [       MAX_BEATS];
  int             segment_first  [MAX_SEGMENTS + 1];
  int             total_beats;
  int             segment_count;

  string          case_dir;
  int             seed;
  int             gap_percent;
  int             gap_longest;
  int             segment;
  int             next_beat;
  int             segment_end;
  longint         earliest;
  logic           started;
  logic           previous_rst_n;
  logic           have_beat;

  task automatic fail(input string text);
    error_count++;
    if (error_count <= MAX_MESSAGES) $display("ERROR t=%0d source: %s", clock_index, text);
  endtask

  // Read beats.txt, splitting it at its RESET lines
  task automatic load_beats(input string path);
    int             descriptor;
    int             line_number;
    string          line;
    string          word;
    longint         clock;
    int             last;
    logic   [127:0] data;
    int             fields;

    total_beats = 0;
    segment_count = 1;
    segment_first[0] = 0;
    descriptor = $fopen(path, "r");
    if (descriptor == 0) begin
      $display("ERROR cannot open %s", path);
      file_errors++;
      return;
    end
    line_number = 0;
    while (!$feof(
        descriptor
    )) begin
      line = "";
      if ($fgets(line, descriptor) == 0) break;
      line_number++;
      word = "";
      if ($sscanf(line, "%s", word) != 1) continue;

      // Start the next reset segment
      if (word == "RESET") begin
        if (segment_count >= MAX_SEGMENTS) begin
          $display("ERROR %s:%0d: too many reset segments", path, line_number);
          file_errors++;
          break;
        end
        segment_first[segment_count] = total_beats;
        segment_count++;
        continue;
      end

      // Earliest clock, tlast and the beat, bit 127 first
      fields = $sscanf(line, "%d %d %h", clock, last, data);
      if (fields != 3 || clock < 0 || last < 0 || last > 1) begin
        $display("ERROR %s:%0d: unparsed beat", path, line_number);
        file_errors++;
        continue;
      end
      if (total_beats >= MAX_BEATS) begin
        $display("ERROR %s:%0d: more than %0d beats", path, line_number, MAX_BEATS);
        file_errors++;
        break;
      end
      beat_clock[total_beats] = clock;
      beat_last[total_beats]  = last[0];
      beat_data[total_beats]  = data;
      total_beats++;
    end
    $fclose(descriptor);
    segment_first[segment_count] = total_beats;
    $display("[tb] %0d beats in %0d reset segments read from %s", total_beats, segment_count, path);
  endtask

  // Read the gap setting from source.txt
  task automatic load_gaps(input string path);
    int    descriptor;
    string word;
    descriptor = $fopen(path, "r");
    if (descriptor == 0) begin
      $display("ERROR cannot open %s", path);
      file_errors++;
      return;
    end
    if ($fscanf(
            descriptor, "%s %d %d", word, gap_percent, gap_longest
        ) != 3 || word != "gaps" || gap_percent < 0 || gap_percent > 100 || gap_longest < 1) begin
      $display("ERROR %s: unparsed gap setting", path);
      file_errors++;
      gap_percent = 0;
    end
    if (gap_longest < 1) gap_longest = 1;
    $fclose(descriptor);
    $display("[tb] source gaps: %0d %% of beats delayed by up to %0d clocks", gap_percent, gap_longest);
  endtask

  // Clocks of a gap beyond the first
  function automatic int unsigned gap_draw();
    int unsigned draw;
    draw = $unsigned($random(seed));
    return draw % $unsigned(gap_longest);
  endfunction

  // Offer the next beat from its clock on, and after its gap; once offered it holds until taken
  assign have_beat = next_beat < segment_end;
  assign tvalid = rst_n && have_beat && clock_index >= 64'(beat_clock[next_beat]) && clock_index >= 64'(earliest);
  assign tdata = have_beat ? beat_data[next_beat] : '0;
  assign tlast = have_beat ? beat_last[next_beat] : 1'b0;
  assign idle = !have_beat;

  initial begin
    beat_count = 0;
    gap_count = 0;
    stall_clocks = 0;
    file_errors = 0;
    error_count = 0;
    gap_percent = 0;
    gap_longest = 1;
    earliest = 0;
    started = 1'b0;
    previous_rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed = seed ^ SEED_MASK;
    if (!$value$plusargs("case=%s", case_dir)) case_dir = ".";
    load_beats({case_dir, "/beats.txt"});
    load_gaps({case_dir, "/source.txt"});
    segment = 0;
    next_beat = 0;
    segment_end = segment_first[1];
  end

  always @(posedge clk) begin
    previous_rst_n <= rst_n;
    if (!rst_n) begin
      if (tready !== 1'b0) fail($sformatf("tready %b while rst_n is low", tready));
      earliest <= 0;

      // Drop what is left of the segment when a commanded reset starts
      if (started && previous_rst_n) begin
        if (have_beat) begin
          $display("[tb] t=%0d reset discards %0d beats", clock_index, segment_end - next_beat);
        end
        if (segment + 1 < segment_count) begin
          next_beat   <= segment_first[segment+1];
          segment_end <= segment_first[segment+2];
        end else begin
          next_beat   <= total_beats;
          segment_end <= total_beats;
        end
        segment <= segment + 1;
      end
    end else begin
      started <= 1'b1;
      if ($isunknown(tready)) fail("tready unknown out of reset");
      if (tvalid && tready !== 1'b1) stall_clocks <= stall_clocks + 1;
      if (tvalid && tready === 1'b1) begin
        next_beat  <= next_beat + 1;
        beat_count <= beat_count + 1;

        // Hold the next beat back for a random gap
        if (gap_percent != 0 && $unsigned($random(seed)) % 100 < gap_percent) begin
          earliest  <= longint'(clock_index) + 2 + longint'(gap_draw());
          gap_count <= gap_count + 1;
        end else begin
          earliest <= longint'(clock_index) + 1;
        end
      end
    end
  end

  // Beats of segments that the run never reached
  function automatic int unreached_beats();
    if (segment + 1 >= segment_count) return 0;
    return total_beats - segment_first[segment+1];
  endfunction

endmodule
