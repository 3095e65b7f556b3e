// APB master of the companion blocks' testbenches

// LOG_NAME is untyped, because Icarus cannot pass a string parameter down through another one
module slk_tb_companion_apb_master #(
    parameter LOG_NAME = "apb_log.txt",
    parameter logic [31:0] SEED_MASK = 32'h0,
    parameter int unsigned REGISTER_WAITS = 2,
    parameter logic [15:0] WINDOW_LOW = 16'h0000,
    parameter logic [15:0] WINDOW_HIGH = 16'h0000,
    parameter int unsigned WINDOW_WAITS = 4,
    parameter int unsigned TIMEOUT_WAITS = 64,
    parameter bit ABANDON_ALLOWED = 1'b1
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [63:0] clock_index,
    input  logic        start,
    input  logic        request_write,
    input  logic        request_expect_error,
    input  logic        request_check_status,
    input  logic        request_check_data,
    input  logic [15:0] request_addr,
    input  logic [31:0] request_wdata,
    input  logic [ 3:0] request_strb,
    input  logic [31:0] request_expected,
    input  logic [31:0] request_mask,
    input  logic [31:0] request_line,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [15:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr,
    output logic        idle,
    output int          read_count,
    output int          write_count,
    output int          error_responses,
    output int          abandoned_count,
    output int          register_accesses,
    output int          window_accesses,
    output int          worst_register_waits,
    output int          worst_window_waits,
    output int          error_count
);

  localparam int MAX_MESSAGES = 50;

  logic               busy;
  int unsigned        waits;
  longint             setup_clock;
  logic               held_write;
  logic               held_expect_error;
  logic               held_check_status;
  logic               held_check_data;
  logic        [15:0] held_addr;
  logic        [31:0] held_wdata;
  logic        [ 3:0] held_strb;
  logic        [31:0] held_expected;
  logic        [31:0] held_mask;
  logic        [31:0] held_line;
  logic        [ 2:0] held_prot;
  logic        [ 2:0] next_prot;
  logic               held_window;
  int unsigned        expected_waits;
  int                 seed;
  int                 log_file;
  string              out_dir;
  string              log_name;
  string              write_error;
  logic               started;
  logic               previous_rst_n;

  task automatic fail(input string text);
    error_count++;
    if (error_count <= MAX_MESSAGES) begin
      $display("ERROR t=%0d apb (line %0d, address 0x%04h): %s", clock_index, held_line, held_addr,
               text);
    end
  endtask

  task automatic protocol_error(input string text);
    error_count++;
    if (error_count <= MAX_MESSAGES) $display("ERROR t=%0d apb: %s", clock_index, text);
  endtask

  // The default, empty window makes both compares constant
  // verilator lint_off UNSIGNED
  function automatic logic in_window(input logic [15:0] address);
    return address >= WINDOW_LOW && address < WINDOW_HIGH;
  endfunction
  // verilator lint_on UNSIGNED

  // Drive the pins from the request in its setup clock. PSEL and PENABLE fall
  // in the clock in which rst_n does, because a reset abandons the transfer.
  assign psel = rst_n && (start || busy);
  assign penable = rst_n && busy;
  assign pwrite = start ? request_write : held_write;
  assign paddr = start ? request_addr : held_addr;
  assign pwdata = start ? request_wdata : held_wdata;
  assign pstrb = start ? request_strb : held_strb;
  assign pprot = start ? next_prot : held_prot;
  assign idle = !busy;
  assign expected_waits = held_window ? WINDOW_WAITS : REGISTER_WAITS;

  initial begin
    busy = 1'b0;
    waits = 0;
    setup_clock = 0;
    held_write = 1'b0;
    held_expect_error = 1'b0;
    held_check_status = 1'b0;
    held_check_data = 1'b0;
    held_addr = '0;
    held_wdata = '0;
    held_strb = '0;
    held_expected = '0;
    held_mask = '0;
    held_line = '0;
    held_prot = '0;
    held_window = 1'b0;
    read_count = 0;
    write_count = 0;
    error_responses = 0;
    abandoned_count = 0;
    register_accesses = 0;
    window_accesses = 0;
    worst_register_waits = 0;
    worst_window_waits = 0;
    error_count = 0;
    started = 1'b0;
    previous_rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed = seed ^ SEED_MASK;
    next_prot = 3'($random(seed));
    if (!$value$plusargs("out=%s", out_dir) && !$value$plusargs("case=%s", out_dir)) out_dir = ".";
    log_name = $sformatf("%0s", LOG_NAME);
    log_file = $fopen({out_dir, "/", log_name}, "w");
    if (log_file == 0) begin
      $display("ERROR cannot write %s/%s", out_dir, log_name);
      error_count++;
    end
  end

  // Check and log a completed access
  task automatic complete();
    if (held_window) begin
      window_accesses <= window_accesses + 1;
      if (waits > worst_window_waits) worst_window_waits <= waits;
    end else begin
      register_accesses <= register_accesses + 1;
      if (waits > worst_register_waits) worst_register_waits <= waits;
    end
    if (waits != expected_waits) begin
      fail($sformatf("pready after %0d wait states, expected %0d", waits, expected_waits));
    end
    if ($isunknown(pslverr)) fail("pslverr unknown");
    if (pslverr === 1'b1) error_responses <= error_responses + 1;
    if (held_check_status && pslverr !== held_expect_error) begin
      fail($sformatf("pslverr %b, expected %b", pslverr, held_expect_error));
    end
    if (held_write) begin
      write_count <= write_count + 1;
    end else begin
      read_count <= read_count + 1;
      if ($isunknown(prdata)) fail("read data unknown");
      if (held_check_data && (prdata & held_mask) !== (held_expected & held_mask)) begin
        fail($sformatf(
             "read 0x%08h, expected 0x%08h under mask 0x%08h", prdata, held_expected, held_mask));
      end
    end
    if (log_file != 0) begin
      $fdisplay(log_file, "%0d %0d %s 0x%04h 0x%08h 0x%1h %0d", setup_clock, clock_index,
                held_write ? "W" : "R", held_addr, held_write ? held_wdata : prdata, held_strb,
                pslverr === 1'b1);
    end
  endtask

  // Log a transfer that reset cut off in its setup or access phase
  task automatic abandon(input longint setup, input logic write, input logic [15:0] address,
                         input logic [31:0] data, input logic [3:0] strobe, input logic [31:0] line);
    abandoned_count <= abandoned_count + 1;
    if (!ABANDON_ALLOWED) fail("transfer abandoned by reset");
    $display("[tb] t=%0d reset abandons the access of line %0d", clock_index, line);
    if (log_file != 0) begin
      $fdisplay(log_file, "%0d %0d %s 0x%04h 0x%08h 0x%1h abandoned", setup, clock_index,
                write ? "W" : "R", address, write ? data : 32'h0, strobe);
    end
  endtask

  always @(posedge clk) begin
    // Randomize the ignored protection bits
    if (start) next_prot <= 3'($random(seed));
    previous_rst_n <= rst_n;

    if (!rst_n) begin
      busy <= 1'b0;
      if (busy) begin
        abandon(setup_clock, held_write, held_addr, held_wdata, held_strb, held_line);
      end else if (start) begin
        abandon(longint'(clock_index), request_write, request_addr, request_wdata, request_strb,
                request_line);
      end
      if (pready !== 1'b0 || pslverr !== 1'b0) begin
        protocol_error($sformatf("pready %b pslverr %b while rst_n is low", pready, pslverr));
      end
      if (started && previous_rst_n && log_file != 0) $fdisplay(log_file, "RESET");
    end else begin
      started <= 1'b1;
      if (start && busy) begin
        fail("next request while the access is under way; request dropped");
      end else if (start) begin
        busy <= 1'b1;
        waits <= 0;
        setup_clock <= longint'(clock_index);
        held_write <= request_write;
        held_expect_error <= request_expect_error;
        held_check_status <= request_check_status;
        held_check_data <= request_check_data;
        held_addr <= request_addr;
        held_wdata <= request_wdata;
        held_strb <= request_strb;
        held_expected <= request_expected;
        held_mask <= request_mask;
        held_line <= request_line;
        held_prot <= next_prot;
        held_window <= in_window(request_addr);
        if (pready !== 1'b0 || pslverr !== 1'b0)
          protocol_error("pready or pslverr in the setup clock");
      end

      // Access phase until pready
      if (busy) begin
        if (pready === 1'b1) begin
          complete();
          busy <= 1'b0;
        end else begin
          if (pready !== 1'b0) fail($sformatf("pready %b", pready));
          if (pslverr !== 1'b0) fail("pslverr without pready");
          waits <= waits + 1;
          if (waits + 1 > TIMEOUT_WAITS) begin
            fail($sformatf("no pready after %0d wait states; access abandoned", TIMEOUT_WAITS));
            busy <= 1'b0;
          end
        end
      end else if (!start && (pready !== 1'b0 || pslverr !== 1'b0)) begin
        protocol_error($sformatf("pready %b pslverr %b outside an access phase", pready, pslverr));
      end
    end
  end

  // Close the log, reporting a write that failed on the way (a full disk)
  task automatic close_log();
    if (log_file != 0) begin
      $fflush(log_file);
      if ($ferror(log_file, write_error) != 0)
        $display("ERROR writing %s/%s: %s", out_dir, log_name, write_error);
      $fclose(log_file);
    end
    log_file = 0;
  endtask

endmodule
