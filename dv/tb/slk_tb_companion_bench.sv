// Commands, beats and logs of a companion block's testbench

// LOG_NAME is untyped, as in the APB master
module slk_tb_companion_bench #(
    parameter LOG_NAME = "apb_log.txt",
    parameter logic [31:0] SEED_MASK = 32'h0,
    parameter logic [15:0] WINDOW_LOW = 16'h0000,
    parameter logic [15:0] WINDOW_HIGH = 16'h0000,
    parameter int unsigned WINDOW_ACCESS_CLOCKS = 6,
    parameter bit ABANDON_ALLOWED = 1'b1
) (
    input  logic         clk,
    output logic         rst_n,
    output logic         tvalid,
    input  logic         tready,
    output logic [127:0] tdata,
    output logic         tlast,
    output logic         psel,
    output logic         penable,
    output logic         pwrite,
    output logic [ 15:0] paddr,
    output logic [ 31:0] pwdata,
    output logic [  3:0] pstrb,
    output logic [  2:0] pprot,
    input  logic [ 31:0] prdata,
    input  logic         pready,
    input  logic         pslverr,
    input  logic         irq,
    output logic [ 63:0] clock_index,
    output logic [ 63:0] clock_total,
    output logic         finished,
    output int           logged_beats,
    output int           irq_changes,
    output int           read_count,
    output int           write_count,
    output int           error_responses,
    output int           abandoned_count,
    output int           register_accesses,
    output int           window_accesses,
    output int           worst_register_waits,
    output int           worst_window_waits
);

  // Sequencer requests
  logic               apb_start;
  logic               apb_write;
  logic               apb_expect_error;
  logic               apb_check_status;
  logic               apb_check_data;
  logic        [15:0] apb_addr;
  logic        [31:0] apb_wdata;
  logic        [ 3:0] apb_strb;
  logic        [31:0] apb_expected;
  logic        [31:0] apb_mask;
  logic        [31:0] apb_line;
  logic               ended;

  // Results of the models
  logic               source_idle;
  logic               apb_idle;
  int                 sequencer_errors;
  int                 source_errors;
  int                 beat_file_errors;
  int                 apb_errors;
  int                 beat_errors;
  int                 irq_errors;

  assign finished = ended && source_idle && apb_idle;

  slk_tb_sequencer #(
      .LONG_ACCESS_LOW(32'(WINDOW_LOW)),
      .LONG_ACCESS_HIGH(32'(WINDOW_HIGH)),
      .LONG_ACCESS_CLOCKS(WINDOW_ACCESS_CLOCKS)
  ) u_sequencer (
      .clk(clk),
      .rst_n(rst_n),
      .clock_index(clock_index),
      .clock_total(clock_total),
      .apb_start(apb_start),
      .apb_write(apb_write),
      .apb_expect_error(apb_expect_error),
      .apb_check_status(apb_check_status),
      .apb_check_data(apb_check_data),
      .apb_addr(apb_addr),
      .apb_wdata(apb_wdata),
      .apb_strb(apb_strb),
      .apb_expected(apb_expected),
      .apb_mask(apb_mask),
      .apb_line(apb_line),
      .sync_start(),
      .ready_percent(),
      .ended(ended),
      .error_count(sequencer_errors)
  );

  slk_tb_companion_apb_master #(
      .LOG_NAME(LOG_NAME),
      .SEED_MASK(SEED_MASK),
      .WINDOW_LOW(WINDOW_LOW),
      .WINDOW_HIGH(WINDOW_HIGH),
      .ABANDON_ALLOWED(ABANDON_ALLOWED)
  ) u_apb_master (
      .clk(clk),
      .rst_n(rst_n),
      .clock_index(clock_index),
      .start(apb_start),
      .request_write(apb_write),
      .request_expect_error(apb_expect_error),
      .request_check_status(apb_check_status),
      .request_check_data(apb_check_data),
      .request_addr(apb_addr),
      .request_wdata(apb_wdata),
      .request_strb(apb_strb),
      .request_expected(apb_expected),
      .request_mask(apb_mask),
      .request_line(apb_line),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .idle(apb_idle),
      .read_count(read_count),
      .write_count(write_count),
      .error_responses(error_responses),
      .abandoned_count(abandoned_count),
      .register_accesses(register_accesses),
      .window_accesses(window_accesses),
      .worst_register_waits(worst_register_waits),
      .worst_window_waits(worst_window_waits),
      .error_count(apb_errors)
  );

  slk_tb_axis_source u_axis_source (
      .clk(clk),
      .rst_n(rst_n),
      .clock_index(clock_index),
      .tvalid(tvalid),
      .tready(tready),
      .tdata(tdata),
      .tlast(tlast),
      .idle(source_idle),
      .beat_count(),
      .file_errors(beat_file_errors),
      .error_count(source_errors)
  );

  slk_tb_beat_logger u_beat_logger (
      .clk(clk),
      .rst_n(rst_n),
      .clock_index(clock_index),
      .tvalid(tvalid),
      .tready(tready),
      .tdata(tdata),
      .tlast(tlast),
      .beat_count(logged_beats),
      .error_count(beat_errors)
  );

  slk_tb_irq_logger u_irq_logger (
      .clk(clk),
      .rst_n(rst_n),
      .clock_index(clock_index),
      .irq(irq),
      .change_count(irq_changes),
      .error_count(irq_errors)
  );

  function automatic int input_errors();
    return sequencer_errors + beat_file_errors;
  endfunction

  function automatic int total_errors();
    return sequencer_errors + beat_file_errors + source_errors + apb_errors + beat_errors +
        irq_errors;
  endfunction

  function automatic int unreached_beats();
    return u_axis_source.unreached_beats();
  endfunction

  task automatic close_logs();
    u_apb_master.close_log();
    u_beat_logger.close_log();
    u_irq_logger.close_log();
  endtask

endmodule
