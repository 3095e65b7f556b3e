// APB master with fixed two-wait-state timing

module slk_tb_apb_master (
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
    output int          read_count,
    output int          write_count,
    output int          error_count
);

  localparam int unsigned ACCESS_CLOCKS = 3;
  localparam int MAX_MESSAGES = 50;

  logic         busy;
  logic  [ 1:0] phase;
  logic         held_write;
  logic         held_expect_error;
  logic         held_check_status;
  logic         held_check_data;
  logic  [15:0] held_addr;
  logic  [31:0] held_wdata;
  logic  [ 3:0] held_strb;
  logic  [31:0] held_expected;
  logic  [31:0] held_mask;
  logic  [31:0] held_line;
  logic  [ 2:0] held_prot;
  logic  [ 2:0] next_prot;
  int           seed;
  int           log_file;
  string        out_dir;
  logic         started;
  logic         previous_rst_n;

  task automatic fail(input string text);
    error_count++;
    if (error_count <= MAX_MESSAGES) begin
      $display("ERROR t=%0d apb (cmds.txt line %0d, address 0x%04h): %s", clock_index, held_line,
               held_addr, text);
    end
  endtask

  task automatic protocol_error(input string text);
    error_count++;
    if (error_count <= MAX_MESSAGES) $display("ERROR t=%0d apb: %s", clock_index, text);
  endtask

  // Bus pins follow the request in its setup clock
  assign psel = start || busy;
  assign penable = busy;
  assign pwrite = start ? request_write : held_write;
  assign paddr = start ? request_addr : held_addr;
  assign pwdata = start ? request_wdata : held_wdata;
  assign pstrb = start ? request_strb : held_strb;
  assign pprot = start ? next_prot : held_prot;

  initial begin
    busy = 1'b0;
    phase = '0;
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
    read_count = 0;
    write_count = 0;
    error_count = 0;
    started = 1'b0;
    previous_rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    next_prot = 3'($random(seed));
    if (!$value$plusargs("out=%s", out_dir) && !$value$plusargs("case=%s", out_dir)) out_dir = ".";
    log_file = $fopen({out_dir, "/apb.txt"}, "w");
    if (log_file == 0) begin
      $display("ERROR cannot write %s/apb.txt", out_dir);
      error_count++;
    end
  end

  always @(posedge clk) begin
    // The protection bits are ignored, so they are random
    if (start) next_prot <= 3'($random(seed));
    previous_rst_n <= rst_n;
    if (rst_n) started <= 1'b1;

    if (!rst_n) begin
      if (busy) fail("transfer abandoned by reset");
      busy  <= 1'b0;
      phase <= '0;
      if (pready !== 1'b0 || pslverr !== 1'b0 || prdata !== '0) begin
        protocol_error(
            $sformatf(
            "pready %b pslverr %b prdata 0x%08h while rst_n is low", pready, pslverr, prdata));
      end

      // Mark a commanded reset in the log
      if (started && previous_rst_n && log_file != 0) $fdisplay(log_file, "# RESET");
    end else if (start) begin
      busy <= 1'b1;
      phase <= 2'd1;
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
      if (pready === 1'b1 || pslverr === 1'b1) begin
        protocol_error("pready or pslverr in the setup clock");
      end
    end else if (busy) begin
      if (phase < 2'(ACCESS_CLOCKS)) begin
        if (pready !== 1'b0)
          fail($sformatf("pready %b in access clock %0d, expected 0", pready, phase));
        if (pslverr !== 1'b0) fail("pslverr without pready");
        phase <= phase + 1'b1;
      end else begin
        busy  <= 1'b0;
        phase <= '0;
        if (pready !== 1'b1) begin
          fail("no pready in the third access clock");
        end else begin
          if ($isunknown(pslverr)) fail("pslverr unknown");
          if (held_check_status && pslverr !== held_expect_error) begin
            fail($sformatf("pslverr %b, expected %b", pslverr, held_expect_error));
          end
          if (!held_write) begin
            read_count <= read_count + 1;
            if (held_check_data && (prdata & held_mask) !== (held_expected & held_mask)) begin
              fail(
                  $sformatf(
                  "read 0x%08h, expected 0x%08h under mask 0x%08h", prdata, held_expected, held_mask
                  ));
            end
            if (log_file != 0) begin
              $fdisplay(log_file, "%0d %04h %08h %0d", clock_index, held_addr, prdata,
                        pslverr === 1'b1);
            end
            if (pslverr === 1'b1) begin
              $display("[tb] t=%0d read 0x%04h = 0x%08h with pslverr", clock_index, held_addr,
                       prdata);
            end else begin
              $display("[tb] t=%0d read 0x%04h = 0x%08h", clock_index, held_addr, prdata);
            end
          end else begin
            write_count <= write_count + 1;
          end
        end
      end
    end else if (pready !== 1'b0 || pslverr !== 1'b0) begin
      protocol_error($sformatf("pready %b pslverr %b outside an access phase", pready, pslverr));
    end
  end

  // Close the log when the testbench ends
  task automatic close_log();
    if (log_file != 0) $fclose(log_file);
    log_file = 0;
  endtask

endmodule
