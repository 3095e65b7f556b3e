// Analyzer cover points

module slk_tb_analyzer_cover (
    input logic clk,
    input logic rst_n,
    input logic frame_early_last,
    input logic frame_missing_last,
    input logic refused_start,
    input logic refused_stop,
    input logic refused_clear,
    input logic refused_enable,
    input logic break_stored,
    input logic anchor_moved,
    input logic ra_bin_255,
    input logic a_bin_255,
    input logic rossi_truncated,
    input logic history_full,
    input logic ra_read_stalled,
    input logic a_read_stalled,
    input logic rossi_read_stalled
);

  localparam int unsigned EVENTS = 15;

  // The disable condition reads rst_n after the clock edge, which leaves the last clock of
  // a reset live. Every attempt therefore also needs rst_n as sampled, and an attempt that
  // looks back needs the clocks it reads out of reset.

  // Cover points
  cover_frame_early_last :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && frame_early_last);
  cover_frame_missing_last :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && frame_missing_last);
  cover_refused_start :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && refused_start);
  cover_refused_stop :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && refused_stop);
  cover_refused_clear :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && refused_clear);
  cover_refused_enable :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && refused_enable);
  cover_break :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && break_stored);
  cover_anchor_move :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && anchor_moved);
  cover_ra_bin_255 :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && ra_bin_255);
  cover_a_bin_255 :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && a_bin_255);
  cover_rossi_truncated :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && rossi_truncated);
  cover_history_full :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && history_full);
  cover_ra_read_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && ra_read_stalled);
  cover_a_read_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && a_read_stalled);
  cover_rossi_read_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && rossi_read_stalled);

  // Count for the end of the run
  logic [EVENTS-1:0] seen;
  int                counts [EVENTS];

  assign seen = {
    frame_early_last,
    frame_missing_last,
    refused_start,
    refused_stop,
    refused_clear,
    refused_enable,
    break_stored,
    anchor_moved,
    ra_bin_255,
    a_bin_255,
    rossi_truncated,
    history_full,
    ra_read_stalled,
    a_read_stalled,
    rossi_read_stalled
  };

  initial begin
    for (int index = 0; index < EVENTS; index++) counts[index] = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int index = 0; index < EVENTS; index++) begin
        if (seen[EVENTS-1-index]) counts[index] <= counts[index] + 1;
      end
    end
  end

  final begin
    $display("[tb] cover analyzer framing: %0d early tlast, %0d missing tlast", counts[0], counts[1]);
    $display("[tb] cover analyzer refused: %0d START, %0d STOP, %0d CLEAR, %0d ENABLE", counts[2],
             counts[3], counts[4], counts[5]);
    $display("[tb] cover analyzer input: %0d breaks, %0d anchor moves, %0d clocks history full",
             counts[6], counts[7], counts[11]);
    $display("[tb] cover analyzer engines: %0d R+A bin 255, %0d A bin 255, %0d truncated windows",
             counts[8], counts[9], counts[10]);
    $display("[tb] cover analyzer reads beside an increment: %0d R+A, %0d A, %0d Rossi", counts[12],
             counts[13], counts[14]);
  end

endmodule

// Events inside the analyzer, bound at its top
// An anchor move and a break are counted only after a stored event, because the
// first store after ENABLE is always both.
bind slk_analyzer_top slk_tb_analyzer_cover u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .frame_early_last(u_input.frame_error && u_input.s_axis_tlast && control.enable),
    .frame_missing_last(u_input.frame_error && !u_input.s_axis_tlast && control.enable),
    .refused_start(u_registers.ready_now && u_registers.refused
                   && u_registers.word_q == slk_analyzer_pkg::ADDR_COMMAND[15:2]
                   && u_registers.command_bits == 3'b001),
    .refused_stop(u_registers.ready_now && u_registers.refused
                  && u_registers.word_q == slk_analyzer_pkg::ADDR_COMMAND[15:2]
                  && u_registers.command_bits == 3'b010),
    .refused_clear(u_registers.ready_now && u_registers.refused
                   && u_registers.word_q == slk_analyzer_pkg::ADDR_COMMAND[15:2]
                   && u_registers.command_bits == 3'b100),
    .refused_enable(u_registers.ready_now && u_registers.refused
                    && u_registers.word_q == slk_analyzer_pkg::ADDR_CTRL[15:2]),
    .break_stored(u_input.store && u_input.break_mark && u_input.have_last_q),
    .anchor_moved(u_input.becomes_anchor && u_input.have_last_q),
    .ra_bin_255(increment_ra.valid && increment_ra.ready && increment_ra.bin == 255),
    .a_bin_255(increment_a.valid && increment_a.ready && increment_a.bin == 255),
    .rossi_truncated(control.rossi_truncated),
    .history_full(events.full),
    .ra_read_stalled(host_ra.read_request && increment_ra.valid),
    .a_read_stalled(host_a.read_request && increment_a.valid),
    .rossi_read_stalled(host_rossi.read_request && increment_rossi.valid)
);
