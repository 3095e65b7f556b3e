// Command sequencer of the top-level testbench

module slk_tb_sequencer #(
    parameter int unsigned MAX_COMMANDS = 65536,
    parameter int unsigned MAX_ARGS = 3,
    parameter string COMMAND_FILE = "cmds.txt",
    parameter int unsigned LONG_ACCESS_LOW = 0,
    parameter int unsigned LONG_ACCESS_HIGH = 0,
    parameter int unsigned LONG_ACCESS_CLOCKS = 6
) (
    input  logic        clk,
    output logic        rst_n,
    output logic [63:0] clock_index,
    output logic [63:0] clock_total,
    output logic        apb_start,
    output logic        apb_write,
    output logic        apb_expect_error,
    output logic        apb_check_status,
    output logic        apb_check_data,
    output logic [15:0] apb_addr,
    output logic [31:0] apb_wdata,
    output logic [ 3:0] apb_strb,
    output logic [31:0] apb_expected,
    output logic [31:0] apb_mask,
    output logic [31:0] apb_line,
    output logic        sync_start,
    output logic [ 7:0] ready_percent,
    output logic        ended,
    output int          error_count
);

  // Command codes
  localparam int OP_W = 0;
  localparam int OP_WE = 1;
  localparam int OP_R = 2;
  localparam int OP_RE = 3;
  localparam int OP_RL = 4;
  localparam int OP_SYNC = 5;
  localparam int OP_READY = 6;
  localparam int OP_RESET = 7;
  localparam int OP_END = 8;
  localparam int OP_SYNC_AFTER = 9;
  localparam int OP_ABORT = 10;
  localparam int OP_POWERUP = 11;

  localparam int MAX_TOKENS = MAX_ARGS + 2;
  localparam int unsigned ACCESS_CLOCKS = 4;

  string       case_dir;
  int unsigned reset_clocks;
  int unsigned seed;

  longint      command_clock [MAX_COMMANDS];
  int          command_op    [MAX_COMMANDS];
  longint      command_arg   [MAX_COMMANDS] [MAX_ARGS];
  int          command_line  [MAX_COMMANDS];
  int          command_count;

  int          next_command;
  int          reset_left;
  longint      now_clock;
  longint      free_clock;
  longint      sync_clock;

  // Character classes
  function automatic bit is_space(input byte character);
    return character == " " || character == "\t" || character == "\n" || character == 8'd13;
  endfunction

  function automatic byte upper(input byte character);
    if (character >= "a" && character <= "z") return character - 8'd32;
    return character;
  endfunction

  // Decimal or 0x-prefixed hex number, the whole token, or -1
  function automatic longint parse_number(input string text);
    int first;
    longint code;
    longint digit;
    longint value;
    bit hex;
    value = 0;
    hex   = text.len() > 2 && text[0] == "0" && (text[1] == "x" || text[1] == "X");
    first = hex ? 2 : 0;
    if (text.len() <= first) return -1;
    for (int index = first; index < text.len(); index++) begin
      code = longint'(upper(text[index]));
      if (code >= 48 && code <= 57) digit = code - 48;
      else if (hex && code >= 65 && code <= 70) digit = code - 55;
      else return -1;
      value = hex ? value * 16 + digit : value * 10 + digit;
    end
    return value;
  endfunction

  // Compare without regard to case
  function automatic bit same_word(input string text, input string word);
    if (text.len() != word.len()) return 0;
    for (int index = 0; index < text.len(); index++) begin
      if (upper(text[index]) != word[index]) return 0;
    end
    return 1;
  endfunction

  function automatic int op_code(input string text);
    if (same_word(text, "W")) return OP_W;
    if (same_word(text, "WE")) return OP_WE;
    if (same_word(text, "R")) return OP_R;
    if (same_word(text, "RE")) return OP_RE;
    if (same_word(text, "RL")) return OP_RL;
    if (same_word(text, "SYNC")) return OP_SYNC;
    if (same_word(text, "READY")) return OP_READY;
    if (same_word(text, "RESET")) return OP_RESET;
    if (same_word(text, "END")) return OP_END;
    if (same_word(text, "ABORT")) return OP_ABORT;
    if (same_word(text, "POWERUP")) return OP_POWERUP;
    return -1;
  endfunction

  function automatic string op_name(input int op);
    case (op)
      OP_W: return "W";
      OP_WE: return "WE";
      OP_R: return "R";
      OP_RE: return "RE";
      OP_RL: return "RL";
      OP_SYNC, OP_SYNC_AFTER: return "SYNC";
      OP_READY: return "READY";
      OP_RESET: return "RESET";
      OP_ABORT: return "ABORT";
      OP_POWERUP: return "POWERUP";
      default: return "END";
    endcase
  endfunction

  // Smallest and largest argument counts of an op
  function automatic int args_low(input int op);
    case (op)
      OP_W, OP_WE: return 2;
      OP_R: return 3;
      OP_RE, OP_RL, OP_READY, OP_RESET, OP_ABORT, OP_POWERUP: return 1;
      default: return 0;
    endcase
  endfunction

  function automatic int args_high(input int op);
    case (op)
      OP_W, OP_WE, OP_R: return 3;
      OP_POWERUP: return 2;
      OP_RE, OP_RL, OP_READY, OP_RESET, OP_ABORT, OP_SYNC: return 1;
      default: return 0;
    endcase
  endfunction

  task automatic parse_error(input string path, input int line_number, input string text);
    $display("ERROR %s:%0d: %s", path, line_number, text);
    error_count++;
  endtask

  // Read cmds.txt into the command arrays
  task automatic load_commands(input string path);
    int     descriptor;
    int     line_number;
    string  line;
    string  tokens      [MAX_TOKENS];
    int     token_count;
    bit     in_token;
    longint number;
    int     op;
    bit     seen_end;
    byte    character;

    descriptor = $fopen(path, "r");
    if (descriptor == 0) begin
      $display("ERROR cannot open %s", path);
      error_count++;
      return;
    end
    line_number = 0;
    seen_end = 0;
    while (!$feof(
        descriptor
    )) begin
      line = "";
      if ($fgets(line, descriptor) == 0) break;
      line_number++;

      // Split into tokens up to a comment
      token_count = 0;
      in_token = 0;
      for (int index = 0; index < MAX_TOKENS; index++) tokens[index] = "";
      for (int index = 0; index < line.len(); index++) begin
        character = line[index];
        if (character == "#") break;
        if (is_space(character)) begin
          in_token = 0;
        end else begin
          if (!in_token) begin
            in_token = 1;
            token_count++;
          end
          if (token_count <= MAX_TOKENS) begin
            tokens[token_count-1] = {tokens[token_count-1], string'(character)};
          end
        end
      end
      if (token_count == 0) continue;

      // Check the fields
      if (token_count < 2 || token_count > MAX_TOKENS) begin
        parse_error(path, line_number, "unparsed command");
        continue;
      end
      op = op_code(tokens[1]);
      if (op < 0) begin
        parse_error(path, line_number, {"unknown op ", tokens[1]});
        continue;
      end
      if (token_count - 2 < args_low(op) || token_count - 2 > args_high(op)) begin
        parse_error(path, line_number, {"wrong argument count for ", tokens[1]});
        continue;
      end
      if (command_count >= MAX_COMMANDS) begin
        parse_error(path, line_number, "too many commands");
        break;
      end
      number = parse_number(tokens[0]);
      if (number < 0) begin
        parse_error(path, line_number, {"bad clock ", tokens[0]});
        continue;
      end
      command_clock[command_count] = number;

      // SYNC with a delay leaves the command slot free
      if (op == OP_SYNC && token_count == 3) op = OP_SYNC_AFTER;
      command_op[command_count] = op;
      command_line[command_count] = line_number;
      command_arg[command_count][0] = 0;
      command_arg[command_count][1] = 0;
      command_arg[command_count][2] = 64'hF;
      for (int index = 2; index < token_count; index++) begin
        number = parse_number(tokens[index]);
        if (number < 0) parse_error(path, line_number, {"bad number ", tokens[index]});
        command_arg[command_count][index-2] = number;
      end

      // POWERUP sets the length of the first reset and takes no slot
      if (op == OP_POWERUP) begin
        if (command_count != 0 || command_clock[command_count] != 0) begin
          parse_error(path, line_number, "POWERUP must be the first command, in clock 0");
        end else begin
          power_up(path, line_number, command_arg[command_count][0],
                   token_count == 4 ? command_arg[command_count][1] : command_arg[command_count][0]);
        end
        continue;
      end
      if (op == OP_END) seen_end = 1;
      command_count++;
    end
    $fclose(descriptor);
    if (!seen_end) begin
      $display("ERROR %s has no END", path);
      error_count++;
    end
    $display("[tb] %0d commands read from %s", command_count, path);
  endtask

  // Power-up reset of low to high clocks, the length chosen by the seed so that
  // seeds 1, 2 and on give low, low + 1 and on
  task automatic power_up(input string path, input int line_number, input longint low,
                          input longint high);
    if (low < 1 || high < low) begin
      parse_error(path, line_number, "POWERUP needs 1 <= low <= high");
      return;
    end
    reset_clocks = 32'(low + (longint'(seed) - 1) % (high - low + 1));
    $display("[tb] power-up reset of %0d clocks (POWERUP %0d %0d, seed %0d)", reset_clocks, low,
             high, seed);
  endtask

  task automatic issue_apb(input int op, input logic [15:0] address, input logic [31:0] value,
                           input logic [31:0] extra, input int line_number);
    bit write;
    write = op == OP_W || op == OP_WE;
    apb_start <= 1'b1;
    apb_write <= write;
    apb_expect_error <= op == OP_WE || op == OP_RE;
    apb_check_status <= op != OP_RL;
    apb_check_data <= op == OP_R || op == OP_RE;
    apb_addr <= address;
    apb_wdata <= write ? value : 32'h0;
    apb_strb <= write ? extra[3:0] : 4'h0;
    apb_expected <= op == OP_R ? value : 32'h0;
    apb_mask <= op == OP_R ? extra : (op == OP_RE ? 32'hFFFF_FFFF : 32'h0);
    apb_line <= line_number;
  endtask

  // Clocks an APB access occupies, longer in the slow address range
  function automatic int unsigned access_clocks(input longint address);
    if (address >= longint'(LONG_ACCESS_LOW) && address < longint'(LONG_ACCESS_HIGH)) begin
      return LONG_ACCESS_CLOCKS;
    end
    return ACCESS_CLOCKS;
  endfunction

  // Command text for the progress log
  function automatic string describe(input int op, input longint first, input longint second,
                                     input longint third);
    case (op)
      OP_W, OP_WE: return $sformatf("%s 0x%0h 0x%0h 0x%0h", op_name(op), first, second, third);
      OP_R: return $sformatf("R 0x%0h 0x%0h 0x%0h", first, second, third);
      OP_RE, OP_RL: return $sformatf("%s 0x%0h", op_name(op), first);
      OP_READY, OP_RESET, OP_ABORT, OP_SYNC_AFTER: return $sformatf("%s %0d", op_name(op), first);
      default: return op_name(op);
    endcase
  endfunction

  // Start the next command if its clock has come, and give the op started or -1
  task automatic dispatch(output int started);
    int     op;
    longint start;
    started = -1;
    if (ended || next_command >= command_count || error_count != 0) return;
    op = command_op[next_command];
    start = command_clock[next_command] > free_clock ? command_clock[next_command] : free_clock;

    // ABORT keeps its own clock, whatever is under way, and fails once that clock has passed
    if (op == OP_ABORT) begin
      start = command_clock[next_command];
      if (now_clock > start) begin
        parse_error(COMMAND_FILE, command_line[next_command],
                    $sformatf("ABORT for clock %0d reached only in clock %0d", start, now_clock));
        return;
      end
    end
    if (now_clock < start) return;
    $display("[tb] t=%0d %s line %0d: %s", now_clock, COMMAND_FILE, command_line[next_command],
             describe(op, command_arg[next_command][0], command_arg[next_command][1],
                      command_arg[next_command][2]));
    case (op)
      OP_W, OP_WE, OP_R, OP_RE, OP_RL: begin
        issue_apb(op, 16'(command_arg[next_command][0]), 32'(command_arg[next_command][1]),
                  32'(command_arg[next_command][2]), command_line[next_command]);
        free_clock = now_clock + longint'(access_clocks(command_arg[next_command][0]));
      end
      OP_SYNC: begin
        sync_start <= 1'b1;
        free_clock = now_clock + 8;
      end
      OP_SYNC_AFTER: begin
        if (sync_clock >= 0) begin
          parse_error(COMMAND_FILE, command_line[next_command], "SYNC while another is pending");
        end
        if (command_arg[next_command][0] == 0) sync_start <= 1'b1;
        else sync_clock = now_clock + command_arg[next_command][0];
        free_clock = now_clock + 1;
      end
      OP_READY: begin
        ready_percent <= command_arg[next_command][0] > 100 ? 8'd100 : 8'(command_arg[next_command][0]);
        free_clock = now_clock + 1;
      end
      OP_RESET, OP_ABORT: begin
        // Low from this clock for n clocks, then clock 0 again
        rst_n <= 1'b0;
        reset_left = command_arg[next_command][0] < 1 ? 1 : int'(command_arg[next_command][0]);
        free_clock = 0;
        sync_clock = -1;
      end
      default: ended <= 1'b1;
    endcase
    next_command++;
    started = op;
  endtask

  // Start the commands of this clock. An ABORT can share the clock of the
  // command before it, so that reset falls in an access's setup clock.
  task automatic dispatch_clock();
    int op;
    dispatch(op);
    if (op >= 0 && op != OP_RESET && op != OP_ABORT && op != OP_END && next_command < command_count &&
        command_op[next_command] == OP_ABORT) begin
      dispatch(op);
    end
  endtask

  initial begin
    rst_n = 1'b0;
    clock_index = '0;
    clock_total = '0;
    apb_start = 1'b0;
    apb_write = 1'b0;
    apb_expect_error = 1'b0;
    apb_check_status = 1'b0;
    apb_check_data = 1'b0;
    apb_addr = '0;
    apb_wdata = '0;
    apb_strb = '0;
    apb_expected = '0;
    apb_mask = '0;
    apb_line = '0;
    sync_start = 1'b0;
    ready_percent = 8'd100;
    ended = 1'b0;
    error_count = 0;
    command_count = 0;
    next_command = 0;
    now_clock = 0;
    free_clock = 0;
    sync_clock = -1;

    if (!$value$plusargs("case=%s", case_dir)) case_dir = ".";
    if (!$value$plusargs("reset_clocks=%d", reset_clocks)) reset_clocks = 16;
    if (!$value$plusargs("seed=%d", seed) || seed == 0) seed = 1;
    load_commands({case_dir, "/", COMMAND_FILE});
    reset_left = reset_clocks < 1 ? 1 : int'(reset_clocks);
    if (error_count != 0) ended = 1'b1;
  end

  // The clock count and schedule are this block's own working variables
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    apb_start   <= 1'b0;
    sync_start  <= 1'b0;
    clock_total <= clock_total + 1;
    if (reset_left != 0) begin
      reset_left--;

      // The edge after the last reset clock starts clock 0
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        now_clock = 0;
        clock_index <= '0;
        dispatch_clock();
      end
    end else begin
      now_clock++;
      clock_index <= now_clock;
      dispatch_clock();

      // Delayed sync pulse
      if (sync_clock >= 0 && now_clock == sync_clock) begin
        sync_start <= 1'b1;
        sync_clock = -1;
      end
    end
  end
  // verilator lint_on BLKSEQ

endmodule
