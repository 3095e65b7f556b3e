// Multiplicity analyzer top level

module slk_analyzer_top
  import slk_pkg::BEAT_W;
  import slk_analyzer_pkg::*;
#(
    parameter int unsigned BIN_WIDTH = BIN_VALUE_W
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              s_axis_tvalid,
    output logic              s_axis_tready,
    input  logic [BEAT_W-1:0] s_axis_tdata,
    input  logic              s_axis_tlast,
    input  logic              psel,
    input  logic              penable,
    input  logic              pwrite,
    input  logic [      15:0] paddr,
    input  logic [      31:0] pwdata,
    input  logic [       3:0] pstrb,
    input  logic [       2:0] pprot,
    output logic [      31:0] prdata,
    output logic              pready,
    output logic              pslverr,
    output logic              irq
);

  localparam int unsigned ROSSI_HISTOGRAM_BINS = ROSSI_BINS;

  // Refuse a bin width the register window cannot carry
  if (BIN_WIDTH < 2 || BIN_WIDTH > BIN_VALUE_W) begin : gen_bad_bin_width
    $fatal(1, "slk_analyzer_top: BIN_WIDTH must be 2 to %0d", BIN_VALUE_W);
  end

  // Unit connections
  slk_analyzer_control_if control ();
  slk_analyzer_event_if events ();
  slk_analyzer_read_if gate_trigger ();
  slk_analyzer_read_if ra_enter ();
  slk_analyzer_read_if ra_leave ();
  slk_analyzer_read_if a_enter ();
  slk_analyzer_read_if a_leave ();
  slk_analyzer_read_if rossi_trigger ();
  slk_analyzer_increment_if increment_ra ();
  slk_analyzer_increment_if increment_a ();
  slk_analyzer_increment_if increment_rossi ();
  slk_analyzer_host_if host_ra ();
  slk_analyzer_host_if host_a ();
  slk_analyzer_host_if host_rossi ();

  // Record input
  slk_analyzer_input u_input (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .control(control.input_unit),
      .event_out(events.source)
  );

  // Event history
  slk_analyzer_history u_history (
      .clk(clk),
      .rst_n(rst_n),
      .control(control.history),
      .events(events.sink),
      .gate_trigger(gate_trigger.history),
      .ra_enter(ra_enter.history),
      .ra_leave(ra_leave.history),
      .a_enter(a_enter.history),
      .a_leave(a_leave.history),
      .rossi_trigger(rossi_trigger.history)
  );

  // Engines
  slk_analyzer_gates u_gates (
      .clk(clk),
      .rst_n(rst_n),
      .control(control.gates),
      .trigger(gate_trigger.reader),
      .ra_enter(ra_enter.reader),
      .ra_leave(ra_leave.reader),
      .a_enter(a_enter.reader),
      .a_leave(a_leave.reader),
      .ra(increment_ra.source),
      .a(increment_a.source)
  );

  slk_analyzer_rossi u_rossi (
      .clk(clk),
      .rst_n(rst_n),
      .control(control.rossi),
      .trigger(rossi_trigger.reader),
      .rossi(increment_rossi.source)
  );

  // Histograms
  slk_analyzer_histogram #(
      .BINS(MULT_BINS),
      .VALUE_WIDTH(BIN_WIDTH)
  ) u_hist_ra (
      .clk(clk),
      .rst_n(rst_n),
      .increment(increment_ra.sink),
      .host(host_ra.histogram)
  );

  slk_analyzer_histogram #(
      .BINS(MULT_BINS),
      .VALUE_WIDTH(BIN_WIDTH)
  ) u_hist_a (
      .clk(clk),
      .rst_n(rst_n),
      .increment(increment_a.sink),
      .host(host_a.histogram)
  );

  slk_analyzer_histogram #(
      .BINS(ROSSI_HISTOGRAM_BINS),
      .VALUE_WIDTH(BIN_WIDTH)
  ) u_hist_rossi (
      .clk(clk),
      .rst_n(rst_n),
      .increment(increment_rossi.sink),
      .host(host_rossi.histogram)
  );

  // Registers
  slk_analyzer_registers u_registers (
      .clk(clk),
      .rst_n(rst_n),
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
      .irq(irq),
      .control(control.registers),
      .host_ra(host_ra.registers),
      .host_a(host_a.registers),
      .host_rossi(host_rossi.registers)
  );

endmodule
