// Gate sums of one closing event

module slk_gate_sums
  import slk_pkg::*;
#(
    localparam int unsigned BANKS = 2,
    localparam int unsigned BANK_ADDRESS_W = DL_ADDR_W - 1
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         start,
    input  logic     [     DL_ADDR_W-1:0]                gate_start,
    input  logic     [        BASE_W-1:0]                baseline,
    input  logic     [        GATE_W-1:0]                short_len,
    input  logic     [     DL_ADDR_W-1:0]                short_end,
    input  logic     [     DL_ADDR_W-1:0]                tail_before,
    input  logic     [     DL_ADDR_W-1:0]                long_end,
    input  logic     [        GATE_W-1:0]                long_len,
    input  logic     [        GATE_W-1:0]                tail_len,
    input  logic                                         short_is_gate,
    input  logic     [         BANKS-1:0]                bank_writing,
    output logic                                         read_valid,
    output logic                                         read_bank,
    output logic     [BANK_ADDRESS_W-1:0]                read_address,
    input  logic     [         BANKS-1:0][DL_WORD_W-1:0] read_data,
    output logic                                         busy,
    output logic                                         done,
    input  logic                                         take,
    output slk_sum_t                                     short_sum,
    output slk_sum_t                                     tail_sum,
    output slk_sum_t                                     total_sum,
    output logic                                         short_saturated,
    output logic                                         tail_saturated,
    output logic                                         total_saturated,
    output logic                                         bad_sample
);

  localparam int unsigned READS = 4;
  localparam int unsigned READ_INDEX_W = 2;
  localparam int unsigned STEP_W = 4;
  localparam int unsigned PRODUCT_W = GATE_W + BASE_W;
  localparam int unsigned BASE_LOW_W = BASE_W / 2;
  localparam int unsigned PART_W = GATE_W + BASE_LOW_W;
  localparam int unsigned ROUND_SHIFT = 8;
  localparam int unsigned ROUNDED_W = PRODUCT_W - ROUND_SHIFT + 1;
  localparam int unsigned CHARGE_W = PREFIX_W + SUM_FRAC_W;
  localparam int unsigned INTEGRAL_W = CHARGE_W + 2;
  localparam int unsigned GATES = 3;

  // Steps of one event
  localparam logic [STEP_W-1:0] STEP_IDLE = 4'd0;
  localparam logic [STEP_W-1:0] STEP_READ_FIRST = 4'd1;
  localparam logic [STEP_W-1:0] STEP_READ_LAST = 4'd8;
  localparam logic [STEP_W-1:0] STEP_CHARGE = 4'd10;
  localparam logic [STEP_W-1:0] STEP_INTEGRAL = 4'd11;
  localparam logic [STEP_W-1:0] STEP_SATURATE = 4'd12;
  localparam logic [STEP_W-1:0] STEP_DONE = 4'd13;

  // Gate order of the three products and integrals
  localparam int unsigned GATE_SHORT = 0;
  localparam int unsigned GATE_TAIL = 1;
  localparam int unsigned GATE_TOTAL = 2;

  // Read order of the four prefix words
  localparam int unsigned READ_BEFORE = 0;
  localparam int unsigned READ_SHORT_END = 1;
  localparam int unsigned READ_TAIL_BEFORE = 2;
  localparam int unsigned READ_LONG_END = 3;

  typedef logic [DL_ADDR_W-1:0] line_index_t;
  typedef logic signed [INTEGRAL_W-1:0] integral_t;

  logic        [      STEP_W-1:0]                  step_q;
  line_index_t [       READS-1:0]                  read_index_q;
  logic        [       READS-1:0]                  read_done_q;
  logic        [      BASE_W-1:0]                  baseline_q;
  logic        [      GATE_W-1:0]                  tail_length_q;
  logic        [      GATE_W-1:0]                  total_length_q;
  logic                                            tail_empty_q;
  logic                                            short_is_gate_q;

  logic        [READ_INDEX_W-1:0]                  read_slot;
  logic                                            read_issue;
  logic                                            capture_q;
  logic                                            capture_bank_q;
  logic        [READ_INDEX_W-1:0]                  capture_slot_q;
  logic        [       READS-1:0][   PREFIX_W-1:0] prefix_q;
  logic        [       READS-1:0][BAD_COUNT_W-1:0] bad_count_q;

  logic        [      GATE_W-1:0]                  multiplier_length_q;
  logic        [      PART_W-1:0]                  product_high_q;
  logic        [      PART_W-1:0]                  product_low_q;
  logic        [   PRODUCT_W-1:0]                  product_q;
  logic        [     PRODUCT_W:0]                  rounded_sum;
  logic        [   ROUNDED_W-1:0]                  rounded;
  logic        [       GATES-1:0][  ROUNDED_W-1:0] rounded_q;

  logic        [       GATES-1:0][   PREFIX_W-1:0] charge_q;
  logic        [ BAD_COUNT_W-1:0]                  bad_difference_q;
  integral_t   [       GATES-1:0]                  integral_q;
  slk_sum_t    [       GATES-1:0]                  sum_q;
  logic        [       GATES-1:0]                  saturated_q;
  logic                                            bad_sample_q;

  assign busy = step_q != STEP_IDLE;
  assign done = step_q == STEP_DONE;

  // Advance through the steps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q <= STEP_IDLE;
    end else if (step_q == STEP_IDLE) begin
      if (start) begin
        step_q <= STEP_READ_FIRST;
      end
    end else if (step_q == STEP_DONE) begin
      if (take) begin
        step_q <= STEP_IDLE;
      end
    end else begin
      step_q <= step_q + 1'b1;
    end
  end

  // Latch the event and its read indices
  always_ff @(posedge clk) begin
    if (start && step_q == STEP_IDLE) begin
      read_index_q[READ_BEFORE] <= gate_start - 1'b1;
      read_index_q[READ_SHORT_END] <= gate_start + short_end;
      read_index_q[READ_TAIL_BEFORE] <= gate_start + tail_before;
      read_index_q[READ_LONG_END] <= gate_start + long_end;
      baseline_q <= baseline;
      tail_length_q <= tail_len;
      total_length_q <= long_len;
      tail_empty_q <= tail_len == '0;
      short_is_gate_q <= short_is_gate;
    end
  end

  // Pick read 2j in steps 2j+1 and 2j+2, whichever finds its bank free
  assign read_slot = READ_INDEX_W'((step_q - STEP_READ_FIRST) >> 1);
  assign read_issue = step_q >= STEP_READ_FIRST && step_q <= STEP_READ_LAST
      && !read_done_q[read_slot] && !bank_writing[read_index_q[read_slot][0]];
  assign read_valid = read_issue;
  assign read_bank = read_index_q[read_slot][0];
  assign read_address = read_index_q[read_slot][DL_ADDR_W-1:1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_done_q <= '0;
      capture_q   <= 1'b0;
    end else begin
      if (start && step_q == STEP_IDLE) begin
        read_done_q <= '0;
      end else if (read_issue) begin
        read_done_q[read_slot] <= 1'b1;
      end
      capture_q <= read_issue;
    end
  end

  always_ff @(posedge clk) begin
    capture_bank_q <= read_bank;
    capture_slot_q <= read_slot;
  end

  // Capture the word one clock after its read
  always_ff @(posedge clk) begin
    if (capture_q) begin
      prefix_q[capture_slot_q] <= read_data[capture_bank_q][PREFIX_W-1:0];
      bad_count_q[capture_slot_q] <= read_data[capture_bank_q][DL_WORD_W-1:PREFIX_W];
    end
  end

  // Share one multiplier over the three gate lengths
  // Load each length one clock ahead of its product, so the multiplier starts from a register.
  always_ff @(posedge clk) begin
    if (start && step_q == STEP_IDLE) begin
      multiplier_length_q <= short_len;
    end else if (step_q == STEP_READ_FIRST) begin
      multiplier_length_q <= tail_length_q;
    end else if (step_q == STEP_READ_FIRST + 4'd1) begin
      multiplier_length_q <= total_length_q;
    end
  end

  // Multiply by each half of the baseline, then add the halves a clock later
  always_ff @(posedge clk) begin
    product_high_q <= PART_W'(multiplier_length_q) * PART_W'(baseline_q[BASE_W-1:BASE_LOW_W]);
    product_low_q <= PART_W'(multiplier_length_q) * PART_W'(baseline_q[BASE_LOW_W-1:0]);
    product_q <= {product_high_q, BASE_LOW_W'(0)} + PRODUCT_W'(product_low_q);
  end

  // Round n B to two fraction bits, half up
  assign rounded_sum = (PRODUCT_W + 1)'(product_q) + (PRODUCT_W + 1)'(1 << (ROUND_SHIFT - 1));
  assign rounded = ROUNDED_W'(rounded_sum >> ROUND_SHIFT);

  always_ff @(posedge clk) begin
    case (step_q)
      STEP_READ_FIRST + 4'd2: rounded_q[GATE_SHORT] <= rounded;
      STEP_READ_FIRST + 4'd3: rounded_q[GATE_TAIL] <= rounded;
      STEP_READ_FIRST + 4'd4: rounded_q[GATE_TOTAL] <= rounded;
      default: ;
    endcase
  end

  // Raw charge of each gate and the bad-sample count
  always_ff @(posedge clk) begin
    if (step_q == STEP_CHARGE) begin
      charge_q[GATE_SHORT] <= prefix_q[READ_SHORT_END] - prefix_q[READ_BEFORE];
      charge_q[GATE_TOTAL] <= prefix_q[READ_LONG_END] - prefix_q[READ_BEFORE];
      charge_q[GATE_TAIL] <= tail_empty_q ? '0
          : prefix_q[READ_LONG_END] - prefix_q[READ_TAIL_BEFORE];
      bad_difference_q <= (short_is_gate_q ? bad_count_q[READ_SHORT_END]
                                           : bad_count_q[READ_LONG_END])
          - bad_count_q[READ_BEFORE];
    end
  end

  // Integral in Q2 before saturation
  always_ff @(posedge clk) begin
    if (step_q == STEP_INTEGRAL) begin
      for (int gate = 0; gate < GATES; gate++) begin
        integral_q[gate] <= integral_t'({charge_q[gate], SUM_FRAC_W'(0)})
            - integral_t'(rounded_q[gate]);
      end
    end
  end

  // Saturate to the sum width when the bits above it differ from its sign
  always_ff @(posedge clk) begin
    if (step_q == STEP_SATURATE) begin
      for (int gate = 0; gate < GATES; gate++) begin
        if (integral_q[gate][INTEGRAL_W-1:SUM_W-1] == '0
            || integral_q[gate][INTEGRAL_W-1:SUM_W-1] == '1) begin
          sum_q[gate] <= integral_q[gate][SUM_W-1:0];
          saturated_q[gate] <= 1'b0;
        end else begin
          sum_q[gate] <= {
            integral_q[gate][INTEGRAL_W-1], {(SUM_W - 1) {!integral_q[gate][INTEGRAL_W-1]}}
          };
          saturated_q[gate] <= 1'b1;
        end
      end
      bad_sample_q <= bad_difference_q != '0;
    end
  end

  assign short_sum = sum_q[GATE_SHORT];
  assign tail_sum = sum_q[GATE_TAIL];
  assign total_sum = sum_q[GATE_TOTAL];
  assign short_saturated = saturated_q[GATE_SHORT];
  assign tail_saturated = saturated_q[GATE_TAIL];
  assign total_saturated = saturated_q[GATE_TOTAL];
  assign bad_sample = bad_sample_q;

endmodule
