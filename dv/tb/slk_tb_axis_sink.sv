// AXI4-Stream record sink with random back-pressure

module slk_tb_axis_sink (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [ 63:0] clock_index,
    input  logic [  7:0] ready_percent,
    input  logic         tvalid,
    output logic         tready,
    input  logic [127:0] tdata,
    input  logic         tlast,
    input  logic         sync_in,
    output int           record_count,
    output int           error_count
);

  localparam int MAX_MESSAGES = 50;
  localparam int unsigned STALL_SHORTEST = 16;
  localparam int unsigned STALL_SPREAD = 241;

  int                  seed;
  int unsigned         stall_rate;
  int                  log_file;
  string               out_dir;
  logic        [  6:0] draw;
  int unsigned         stall_left;
  logic                beat_odd;
  logic        [127:0] first_beat;
  logic                have_stamp;
  logic        [ 63:0] last_stamp;
  logic        [ 63:0] stamp;
  logic                started;
  logic                previous_rst_n;
  logic                previous_stalled;
  logic        [127:0] previous_tdata;
  logic                previous_tlast;
  logic                previous_sync;

  task automatic fail(input string text);
    error_count++;
    if (error_count <= MAX_MESSAGES) $display("ERROR t=%0d axis: %s", clock_index, text);
  endtask

  // Time stamp of the record in progress
  assign stamp = {
    first_beat[slk_pkg::REC_TS_EXT_LSB+:slk_pkg::TS_EXT_W],
    first_beat[slk_pkg::REC_TS_LSB+:slk_pkg::TS_W]
  };

  // Ready with the commanded probability, off during a long stall
  assign tready = stall_left == 0 && 32'(draw) < 32'(ready_percent);

  initial begin
    record_count = 0;
    error_count = 0;
    stall_left = 0;
    beat_odd = 1'b0;
    first_beat = '0;
    have_stamp = 1'b0;
    last_stamp = '0;
    started = 1'b0;
    previous_rst_n = 1'b0;
    previous_stalled = 1'b0;
    previous_tdata = '0;
    previous_tlast = 1'b0;
    previous_sync = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed = seed ^ 32'h5A17_0C3D;
    draw = 7'($unsigned($random(seed)) % 100);

    // Long stalls start with this chance in 65536 per clock
    if (!$value$plusargs("stall_rate=%d", stall_rate)) stall_rate = 64;
    if (!$value$plusargs("out=%s", out_dir) && !$value$plusargs("case=%s", out_dir)) out_dir = ".";
    log_file = $fopen({out_dir, "/records.txt"}, "w");
    if (log_file == 0) begin
      $display("ERROR cannot write %s/records.txt", out_dir);
      error_count++;
    end
  end

  always @(posedge clk) begin
    // Draw the next clock's ready
    draw <= 7'($unsigned($random(seed)) % 100);
    if (stall_left != 0) begin
      stall_left <= stall_left - 1;
    end else if (ready_percent > 0 && ready_percent < 100 && $unsigned(
            $random(seed)
        ) % 65536 < stall_rate) begin
      stall_left <= STALL_SHORTEST + $unsigned($random(seed)) % STALL_SPREAD;
    end

    previous_rst_n   <= rst_n;
    previous_stalled <= rst_n && tvalid === 1'b1 && !tready;
    previous_tdata   <= tdata;
    previous_tlast   <= tlast;
    previous_sync    <= sync_in;

    if (!rst_n) begin
      if (tvalid !== 1'b0) fail("tvalid while rst_n is low");
      if (started && previous_rst_n) begin
        if (beat_odd) $display("[tb] t=%0d reset after the first beat of a record", clock_index);
        if (log_file != 0) $fdisplay(log_file, "# RESET");
      end
      beat_odd   <= 1'b0;
      have_stamp <= 1'b0;
    end else begin
      started <= 1'b1;
      if (!previous_rst_n && tvalid !== 1'b0) fail("tvalid in the first clock after reset");
      if ($isunknown(tvalid)) fail("tvalid unknown");

      // Held beat under back-pressure
      if (previous_stalled) begin
        if (tvalid !== 1'b1) fail("tvalid dropped before the handshake");
        else if (tdata !== previous_tdata || tlast !== previous_tlast) begin
          fail("tdata or tlast changed before the handshake");
        end
      end

      if (tvalid === 1'b1) begin
        if (tlast !== beat_odd)
          fail($sformatf("tlast %b on beat %0d of a record", tlast, beat_odd));
        if ($isunknown(tdata)) fail("tdata unknown in a valid beat");
      end

      if (tvalid === 1'b1 && tready) begin
        beat_odd <= !beat_odd;
        if (!beat_odd) begin
          first_beat <= tdata;
        end else begin
          record_count <= record_count + 1;
          if (have_stamp && stamp < last_stamp) begin
            fail($sformatf("time stamp 0x%016h after 0x%016h", stamp, last_stamp));
          end
          have_stamp <= 1'b1;
          last_stamp <= stamp;
          if (log_file != 0) $fdisplay(log_file, "%0d %032h %032h", clock_index, first_beat, tdata);
        end
      end

      // Restart the order check at a sync edge, which may load a lower time base. The model
      // check still orders every record by the time base it belongs to.
      if (sync_in === 1'b1 && previous_sync !== 1'b1) have_stamp <= 1'b0;
    end
  end

  task automatic close_log();
    if (log_file != 0) $fclose(log_file);
    log_file = 0;
  endtask

endmodule
