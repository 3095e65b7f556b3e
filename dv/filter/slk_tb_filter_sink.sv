// AXI4-Stream sink of the filter testbench with random back-pressure

module slk_tb_filter_sink #(
    parameter logic [31:0] SEED_MASK = 32'h0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [ 63:0] clock_index,
    input  logic [  7:0] ready_percent,
    input  logic         tvalid,
    output logic         tready,
    input  logic [127:0] tdata,
    input  logic         tlast,
    input  logic         input_ready,
    output int           beat_count,
    output int           stall_count,
    output int           error_count
);

  localparam int MAX_MESSAGES = 50;
  localparam int unsigned STALL_SHORTEST = 16;
  localparam int unsigned STALL_SPREAD = 241;

  int                  seed;
  int unsigned         stall_rate;
  int                  beat_file;
  int                  ready_file;
  string               out_dir;
  string               write_error;
  logic        [  6:0] draw;
  int unsigned         stall_left;
  logic                beat_odd;
  logic                started;
  logic                previous_rst_n;
  logic                previous_stalled;
  logic        [127:0] previous_tdata;
  logic                previous_tlast;
  logic                logged;
  logic        [  1:0] logged_ready;
  longint              last_clock;
  logic        [  1:0] last_ready;

  task automatic fail(input string text);
    error_count++;
    if (error_count <= MAX_MESSAGES) $display("ERROR t=%0d output: %s", clock_index, text);
  endtask

  // Ready with the commanded probability, off during a long stall
  assign tready = stall_left == 0 && 32'(draw) < 32'(ready_percent);

  initial begin
    beat_count = 0;
    stall_count = 0;
    error_count = 0;
    stall_left = 0;
    beat_odd = 1'b0;
    started = 1'b0;
    previous_rst_n = 1'b0;
    previous_stalled = 1'b0;
    previous_tdata = '0;
    previous_tlast = 1'b0;
    logged = 1'b0;
    logged_ready = '0;
    last_clock = -1;
    last_ready = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed = seed ^ SEED_MASK;
    draw = 7'($unsigned($random(seed)) % 100);

    // Long stalls start with this chance in 65536 per clock
    if (!$value$plusargs("stall_rate=%d", stall_rate)) stall_rate = 64;
    if (!$value$plusargs("out=%s", out_dir) && !$value$plusargs("case=%s", out_dir)) out_dir = ".";
    beat_file  = $fopen({out_dir, "/out_beats.txt"}, "w");
    ready_file = $fopen({out_dir, "/ready_log.txt"}, "w");
    if (beat_file == 0 || ready_file == 0) begin
      $display("ERROR cannot write %s/out_beats.txt or %s/ready_log.txt", out_dir, out_dir);
      error_count++;
    end
  end

  always @(posedge clk) begin
    // Draw the next clock's ready
    draw <= 7'($unsigned($random(seed)) % 100);
    if (stall_left != 0) begin
      stall_left <= stall_left - 1;
    end else if (ready_percent > 0 && ready_percent < 100 && $unsigned($random(seed)) % 65536 < stall_rate) begin
      stall_left  <= STALL_SHORTEST + $unsigned($random(seed)) % STALL_SPREAD;
      stall_count <= stall_count + 1;
    end

    previous_rst_n   <= rst_n;
    previous_stalled <= rst_n && tvalid === 1'b1 && !tready;
    previous_tdata   <= tdata;
    previous_tlast   <= tlast;

    if (!rst_n) begin
      if (tvalid !== 1'b0) fail("tvalid while rst_n is low");
      if (started && previous_rst_n) begin
        if (beat_odd) $display("[tb] t=%0d reset after the first beat of an output record", clock_index);
        if (beat_file != 0) $fdisplay(beat_file, "RESET");
        if (ready_file != 0) $fdisplay(ready_file, "RESET");
      end
      beat_odd <= 1'b0;
      logged   <= 1'b0;
    end else begin
      started <= 1'b1;
      if ($isunknown(tvalid)) fail("tvalid unknown");

      // Held beat under back-pressure
      if (previous_stalled) begin
        if (tvalid !== 1'b1) fail("tvalid dropped before the handshake");
        else if (tdata !== previous_tdata || tlast !== previous_tlast) begin
          fail("tdata or tlast changed before the handshake");
        end
      end

      if (tvalid === 1'b1) begin
        if (tlast !== beat_odd) fail($sformatf("tlast %b on beat %0d of a record", tlast, beat_odd));
        if ($isunknown(tdata)) fail("tdata unknown in a valid beat");
      end

      // Every transferred beat, and every change of either ready
      if (tvalid === 1'b1 && tready) begin
        beat_odd   <= !beat_odd;
        beat_count <= beat_count + 1;
        if (beat_file != 0) $fdisplay(beat_file, "%0d %0d %032h", clock_index, tlast, tdata);
      end
      if ($isunknown(input_ready)) fail("s_axis_tready unknown");
      if (!logged || logged_ready != {input_ready === 1'b1, tready}) begin
        logged <= 1'b1;
        logged_ready <= {input_ready === 1'b1, tready};
        if (ready_file != 0) $fdisplay(ready_file, "%0d %0d %0d", clock_index, input_ready === 1'b1, tready);
      end
      last_clock <= longint'(clock_index);
      last_ready <= {input_ready === 1'b1, tready};
    end
  end

  // Close the logs with the last clock seen, reporting a write that failed on the way (a full disk)
  task automatic close_logs();
    if (ready_file != 0 && last_clock >= 0) begin
      $fdisplay(ready_file, "%0d %0d %0d", last_clock, last_ready[1], last_ready[0]);
    end
    if (beat_file != 0) begin
      $fflush(beat_file);
      if ($ferror(beat_file, write_error) != 0) $display("ERROR writing %s/out_beats.txt: %s", out_dir, write_error);
      $fclose(beat_file);
    end
    if (ready_file != 0) begin
      $fflush(ready_file);
      if ($ferror(ready_file, write_error) != 0) $display("ERROR writing %s/ready_log.txt: %s", out_dir, write_error);
      $fclose(ready_file);
    end
    beat_file  = 0;
    ready_file = 0;
  endtask

endmodule
