// Channel configuration registers

module slk_channel_registers
  import slk_pkg::*;
#(
    parameter int unsigned INDEX_W = 4
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        write_enable,
    input  logic          [INDEX_W-1:0] write_index,
    input  logic          [       31:0] write_data,
    input  logic          [        3:0] write_strobe,
    input  logic                        copy,
    input  logic                        read_shadow,
    input  logic                        read_active,
    input  logic          [INDEX_W-1:0] read_index,
    output logic          [       31:0] read_data,
    output slk_chan_cfg_t               config_active
);

  // Register words of one configuration set
  localparam int unsigned WORD_INPUT = 0;
  localparam int unsigned WORD_TRIGGER = 1;
  localparam int unsigned WORD_TIMING = 2;
  localparam int unsigned WORD_GATE_A = 3;
  localparam int unsigned WORD_GATE_B = 4;
  localparam int unsigned WORD_BASELINE = 5;
  localparam int unsigned WORD_EXCURSION = 6;
  localparam int unsigned WORD_PILEUP = 7;
  localparam int unsigned WORD_TAIL_WINDOW = 8;

  // Field limits
  localparam logic [15:0] THRESHOLD_MIN = 16'd1;
  localparam logic [15:0] RISE_MIN = 16'd1;
  localparam logic [15:0] CFD_DELAY_MIN = 16'd1;
  localparam logic [15:0] MIN_WIDTH_MIN = 16'd1;
  localparam logic [15:0] GATE_MIN = 16'd1;
  localparam logic [15:0] SMOOTH_MIN = 16'd1;
  localparam logic [15:0] FIELD_MAX = 16'hFFFF;

  // Build the reset configuration
  function automatic slk_chan_cfg_t config_reset();
    slk_chan_cfg_t cfg;
    cfg.polarity = 1'b0;
    cfg.threshold = SAMPLE_W'(50);
    cfg.rise = RISE_W'(2);
    cfg.cfd_delay = CFD_DELAY_W'(2);
    cfg.cfd_fraction = CFD_FRACTION_W'(77);
    cfg.min_width = MIN_WIDTH_W'(2);
    cfg.holdoff = HOLDOFF_W'(32);
    cfg.pre = PRE_W'(8);
    cfg.short_len = GATE_W'(20);
    cfg.tail_start = TAIL_OFFSET_W'(20);
    cfg.long_len = GATE_W'(200);
    cfg.baseline_shift = 4'd6;
    cfg.baseline_window = SAMPLE_W'(32);
    cfg.excursion_time = 16'd1024;
    cfg.pu_smooth = SMOOTH_W'(2);
    cfg.pu_k = 8'h80;
    cfg.tail_window = TAIL_WINDOW_W'(0);
    return cfg;
  endfunction

  localparam slk_chan_cfg_t CONFIG_RESET = config_reset();

  slk_chan_cfg_t shadow_q;
  slk_chan_cfg_t shadow_d;
  slk_chan_cfg_t active_q;
  logic [31:0] byte_mask;
  logic [31:0] old_word;
  logic [31:0] new_word;

  // Lay out one register word of a configuration set
  function automatic logic [31:0] config_word(input slk_chan_cfg_t cfg,
                                              input logic [INDEX_W-1:0] index);
    logic [31:0] word;
    word = '0;
    case (index)
      INDEX_W'(WORD_INPUT): word[0] = cfg.polarity;
      INDEX_W'(WORD_TRIGGER): begin
        word[13:0]  = cfg.threshold;
        word[19:16] = cfg.rise;
        word[23:20] = cfg.cfd_delay;
        word[31:24] = cfg.cfd_fraction;
      end
      INDEX_W'(WORD_TIMING): begin
        word[3:0]   = cfg.min_width;
        word[25:16] = cfg.holdoff;
      end
      INDEX_W'(WORD_GATE_A): begin
        word[5:0]   = cfg.pre;
        word[24:16] = cfg.short_len;
      end
      INDEX_W'(WORD_GATE_B): begin
        word[7:0]   = cfg.tail_start;
        word[24:16] = cfg.long_len;
      end
      INDEX_W'(WORD_BASELINE): begin
        word[3:0]   = cfg.baseline_shift;
        word[29:16] = cfg.baseline_window;
      end
      INDEX_W'(WORD_EXCURSION): word[15:0] = cfg.excursion_time;
      INDEX_W'(WORD_PILEUP): begin
        word[3:0]  = cfg.pu_smooth;
        word[15:8] = cfg.pu_k;
      end
      INDEX_W'(WORD_TAIL_WINDOW): word[11:0] = cfg.tail_window;
      default: word = '0;
    endcase
    return word;
  endfunction

  // Limit a field value
  function automatic logic [15:0] clamp(input logic [15:0] value, input logic [15:0] low,
                                        input logic [15:0] high);
    logic [15:0] limited;
    limited = value;
    if (value < low) begin
      limited = low;
    end else if (value > high) begin
      limited = high;
    end
    return limited;
  endfunction

  // Merge the written bytes into the old word
  assign byte_mask = {
    {8{write_strobe[3]}}, {8{write_strobe[2]}}, {8{write_strobe[1]}}, {8{write_strobe[0]}}
  };
  assign old_word = config_word(shadow_q, write_index);
  assign new_word = (old_word & ~byte_mask) | (write_data & byte_mask);

  // Store the written word with every field clamped to its range
  always_comb begin
    shadow_d = shadow_q;
    if (write_enable) begin
      case (write_index)
        INDEX_W'(WORD_INPUT): shadow_d.polarity = new_word[0];
        INDEX_W'(WORD_TRIGGER): begin
          shadow_d.threshold =
              SAMPLE_W'(clamp(16'(new_word[13:0]), THRESHOLD_MIN, 16'(SAMPLE_MAX)));
          shadow_d.rise = RISE_W'(clamp(16'(new_word[19:16]), RISE_MIN, FIELD_MAX));
          shadow_d.cfd_delay = CFD_DELAY_W'(clamp(16'(new_word[23:20]), CFD_DELAY_MIN, FIELD_MAX));
          shadow_d.cfd_fraction = new_word[31:24];
        end
        INDEX_W'(WORD_TIMING): begin
          shadow_d.min_width = MIN_WIDTH_W'(clamp(16'(new_word[3:0]), MIN_WIDTH_MIN, FIELD_MAX));
          shadow_d.holdoff   = HOLDOFF_W'(clamp(16'(new_word[25:16]), 16'(HOLDOFF_MIN), FIELD_MAX));
        end
        INDEX_W'(WORD_GATE_A): begin
          shadow_d.pre = PRE_W'(clamp(16'(new_word[5:0]), 16'd0, 16'(PRE_MAX)));
          shadow_d.short_len = GATE_W'(clamp(16'(new_word[24:16]), GATE_MIN, 16'(GATE_MAX)));
        end
        INDEX_W'(WORD_GATE_B): begin
          shadow_d.tail_start = new_word[7:0];
          shadow_d.long_len   = GATE_W'(clamp(16'(new_word[24:16]), GATE_MIN, 16'(GATE_MAX)));
        end
        INDEX_W'(WORD_BASELINE): begin
          shadow_d.baseline_shift  = new_word[3:0];
          shadow_d.baseline_window = new_word[29:16];
        end
        INDEX_W'(WORD_EXCURSION): shadow_d.excursion_time = new_word[15:0];
        INDEX_W'(WORD_PILEUP): begin
          shadow_d.pu_smooth = SMOOTH_W'(clamp(16'(new_word[3:0]), SMOOTH_MIN, 16'(SMOOTH_MAX)));
          shadow_d.pu_k = new_word[15:8];
        end
        INDEX_W'(WORD_TAIL_WINDOW): shadow_d.tail_window = new_word[11:0];
        default: shadow_d = shadow_q;
      endcase
    end
  end

  // Load the shadow and copy it to the active set
  // A write in the copy clock lands in the shadow only, because the copy takes the old shadow.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_q <= CONFIG_RESET;
      active_q <= CONFIG_RESET;
    end else begin
      shadow_q <= shadow_d;
      if (copy) begin
        active_q <= shadow_q;
      end
    end
  end

  assign config_active = active_q;

  // Read either set
  always_comb begin
    read_data = '0;
    if (read_shadow) begin
      read_data = config_word(shadow_q, read_index);
    end else if (read_active) begin
      read_data = config_word(active_q, read_index);
    end
  end

endmodule
