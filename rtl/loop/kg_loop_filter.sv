// ============================================================================
// kg_loop_filter.sv : carrier and code loop filters
// ============================================================================

module kg_loop_filter
  import kg_pkg::*;
  import kg_loop_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      start,
    input loop_job_t                 job,
    input logic signed [PHASE_W-1:0] phase,
    input logic signed [       15:0] early_late,

    output logic               done,
    output logic [ACC_W48-1:0] frequency,
    output logic [ACC_W48-1:0] frequency_rate,
    output logic [ACC_W48-1:0] code,
    output logic [       31:0] carrier_rate,
    output logic [       31:0] code_rate
);

  localparam int STEPS = FILTER_LATENCY - 1;
  localparam int LAST_STEP = STEPS - 1;
  localparam int TERM_W = PRODUCT_W + 1;

  typedef logic signed [ACC_W48-1:0] wide_t;
  typedef logic signed [ACC_W48+1:0] exact_t;

  // ==========================================================================
  // Operands
  // ==========================================================================

  loop_op_e                                op_q;
  logic                                    tracking_q;
  logic signed [        PHASE_W-1:0]       pll_q;
  logic signed [        PHASE_W-1:0]       fll_q;
  logic signed [               15:0]       dll_q;
  wide_t                                   frequency_q;
  wide_t                                   frequency_rate_q;
  wide_t                                   code_q;
  logic        [BANDWIDTH_WORDS-1:0][31:0] coef_q;
  logic        [               31:0]       aiding_q;
  logic        [               31:0]       seed_carrier_q;
  logic        [               31:0]       seed_code_q;
  logic        [               31:0]       rate_max_q;

  always_ff @(posedge clk) begin
    if (start) begin
      op_q <= job.op;
      tracking_q <= job.op == OP_DUMP && job.mode == LOOP_TRACKING;
      pll_q <= pll_error(phase, job.state.data_enable);
      fll_q <= fll_error(phase, job.state.phase, job.state.phase_valid, job.state.data_enable);
      dll_q <= early_late;
      frequency_q <= job.state.frequency;
      code_q <= job.state.code;
      coef_q <= job.coef;
      aiding_q <= (job.op == OP_START) ? job.cfg.aiding : job.state.aiding;
      rate_max_q <= code_rate_max(job.band);

      // Entering tracking starts the frequency rate from zero
      if (job.mode == LOOP_TRACKING &&
          (!job.state.mode_valid || job.state.last_mode != LOOP_TRACKING)) begin
        frequency_rate_q <= '0;
      end else begin
        frequency_rate_q <= job.state.frequency_rate;
      end

      case (job.op)
        OP_START: begin
          seed_carrier_q <= job.cfg.start_carrier_rate;
          seed_code_q    <= job.cfg.start_code_rate;
        end
        OP_CODE: begin
          seed_carrier_q <= job.state.frequency[ACC_W48-1:16];
          seed_code_q    <= job.payload_low;
        end
        default: begin
          seed_carrier_q <= job.payload_low;
          seed_code_q    <= job.payload_low;
        end
      endcase
    end
  end

  // ==========================================================================
  // Steps
  // ==========================================================================

  logic [STEPS-1:0] step_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[STEPS-2:0], start};
    end
  end

  assign done = step_q[LAST_STEP];

  // ==========================================================================
  // Shared multiplier and coefficient scaling
  // ==========================================================================

  logic signed [    MUL_W-1:0] multiplicand;
  logic signed [    MUL_W-1:0] multiplier;
  logic        [          4:0] shift;
  logic signed [PRODUCT_W-1:0] product;
  logic        [         31:0] rate;

  // The aiding product of a dump uses the new carrier rate, and of a START
  // or CODE_RATE record the rate it seeds from.
  assign rate = (op_q == OP_DUMP) ? carrier_rate : seed_carrier_q;

  function automatic logic signed [MUL_W-1:0] unsigned_half(input logic [15:0] half);
    return $signed({1'b0, half});
  endfunction

  always_comb begin
    multiplicand = '0;
    multiplier   = '0;
    shift        = '0;
    for (int step = 0; step < 7; step++) begin
      if (step_q[step]) begin
        case (step)
          0:
          {multiplicand, multiplier, shift} = {
            unsigned_half(coef_q[COEF_K3][15:0]), MUL_W'(pll_q), coef_q[COEF_K3][20:16]
          };
          1:
          {multiplicand, multiplier, shift} = {
            unsigned_half(coef_q[COEF_F2][15:0]), MUL_W'(fll_q), coef_q[COEF_F2][20:16]
          };
          2:
          {multiplicand, multiplier, shift} = {
            unsigned_half(coef_q[COEF_K2][15:0]), MUL_W'(pll_q), coef_q[COEF_K2][20:16]
          };
          3:
          {multiplicand, multiplier, shift} = {
            unsigned_half(coef_q[COEF_F1][15:0]), MUL_W'(fll_q), coef_q[COEF_F1][20:16]
          };
          4:
          {multiplicand, multiplier, shift} = {
            unsigned_half(coef_q[COEF_K1][15:0]), MUL_W'(pll_q), coef_q[COEF_K1][20:16]
          };
          5:
          {multiplicand, multiplier, shift} = {
            unsigned_half(coef_q[COEF_D2][15:0]), MUL_W'(dll_q), coef_q[COEF_D2][20:16]
          };
          default:
          {multiplicand, multiplier, shift} = {
            unsigned_half(coef_q[COEF_D1][15:0]), MUL_W'(dll_q), coef_q[COEF_D1][20:16]
          };
        endcase
      end
    end

    // Aiding partial products, shift 0
    if (step_q[14]) begin
      multiplicand = unsigned_half(aiding_q[15:0]);
      multiplier   = unsigned_half(rate[15:0]);
    end
    if (step_q[15]) begin
      multiplicand = unsigned_half(aiding_q[31:16]);
      multiplier   = unsigned_half(rate[15:0]);
    end
    if (step_q[16]) begin
      multiplicand = unsigned_half(aiding_q[15:0]);
      multiplier   = MUL_W'($signed(rate[31:16]));
    end
    if (step_q[17]) begin
      multiplicand = unsigned_half(aiding_q[31:16]);
      multiplier   = MUL_W'($signed(rate[31:16]));
    end
  end

  kg_loop_multiply multiply_inst (
      .clk    (clk),
      .a      (multiplicand),
      .b      (multiplier),
      .product(product)
  );

  // A product leaves the multiplier three steps after its issue, has half
  // its shift added then and is shifted the step after that.
  logic        [       4:0] shift_issue_q;
  logic        [       4:0] shift_operand_q;
  logic        [       4:0] shift_product_q;
  logic        [       4:0] shift_round_q;
  logic signed [TERM_W-1:0] rounded_q;
  wide_t                    term_q;

  always_ff @(posedge clk) begin
    shift_issue_q   <= shift;
    shift_operand_q <= shift_issue_q;
    shift_product_q <= shift_operand_q;
    shift_round_q   <= shift_product_q;
    if (shift_product_q != '0) begin
      rounded_q <= TERM_W'(product) + (TERM_W'(1) <<< (shift_product_q - 1'b1));
    end else begin
      rounded_q <= TERM_W'(product);
    end
    term_q <= ACC_W48'(rounded_q >>> shift_round_q);
  end

  // ==========================================================================
  // Carrier loop
  // ==========================================================================

  // Sums are formed in 50 bits and limited to 48 once they are complete. A
  // sum in progress is kept as a low half with its carry out and a high half
  // still without that carry, so each term costs one 25-bit add per half and
  // the last carry is taken in the step that completes the sum.
  localparam int EXACT_W = ACC_W48 + 2;
  localparam int LOW_W = 25;
  localparam int HIGH_W = EXACT_W - LOW_W;

  typedef logic [LOW_W-1:0] half_t;
  typedef logic [LOW_W:0] low_t;
  typedef logic [HIGH_W-1:0] high_t;

  function automatic low_t low_sum(input half_t left, input half_t right);
    return {1'b0, left} + {1'b0, right};
  endfunction

  function automatic high_t high_sum(input high_t left, input high_t right, input logic carry);
    return left + right + high_t'(carry);
  endfunction

  function automatic exact_t settle_sum(input high_t high, input low_t low);
    return {high + high_t'(low[LOW_W]), low[LOW_W-1:0]};
  endfunction

  // The top bit of a low difference is its borrow
  function automatic low_t low_difference(input half_t left, input half_t right);
    return {1'b0, left} - {1'b0, right};
  endfunction

  function automatic exact_t settle_difference(input high_t high, input low_t low);
    return {high - high_t'(low[LOW_W]), low[LOW_W-1:0]};
  endfunction

  half_t                      term_low;
  high_t                      term_high;
  half_t                      rate_low;
  high_t                      rate_high;
  half_t                      frequency_low;
  high_t                      frequency_high;
  half_t                      rate_new_low;
  high_t                      rate_new_high;
  half_t                      frequency_new_low;
  high_t                      frequency_new_high;
  half_t                      proportional_low;
  high_t                      proportional_high;

  low_t                       rate_part_low_q;
  high_t                      rate_part_high_q;
  low_t                       rate_sum_low_q;
  high_t                      rate_sum_high_q;
  wide_t                      rate_new_q;
  low_t                       frequency_part_low_q;
  high_t                      frequency_part_high_q;
  low_t                       frequency_loop_low_q;
  high_t                      frequency_loop_high_q;
  low_t                       frequency_sum_low_q;
  high_t                      frequency_sum_high_q;
  wide_t                      frequency_new_q;
  wide_t                      proportional_q;
  logic        [   LOW_W+1:0] output_low_q;
  high_t                      output_high_q;
  exact_t                     output_sum;
  logic signed [ACC_W48-14:0] carrier_wide;

  // Operand halves
  assign {term_high, term_low} = exact_t'(term_q);
  assign {rate_high, rate_low} = exact_t'(frequency_rate_q);
  assign {frequency_high, frequency_low} = exact_t'(frequency_q);
  assign {rate_new_high, rate_new_low} = exact_t'(rate_new_q);
  assign {frequency_new_high, frequency_new_low} = exact_t'(frequency_new_q);
  assign {proportional_high, proportional_low} = exact_t'(proportional_q);

  // o + 2^15, which 50 bits hold because o needs 49
  assign output_sum = {
    output_high_q + high_t'(output_low_q[LOW_W+1:LOW_W]), output_low_q[LOW_W-1:0]
  };

  always_ff @(posedge clk) begin
    if (step_q[5]) begin
      rate_part_low_q  <= low_sum(rate_low, term_low);
      rate_part_high_q <= high_sum(rate_high, term_high, 1'b0);
    end
    if (step_q[6]) begin
      rate_sum_low_q  <= low_sum(rate_part_low_q[LOW_W-1:0], term_low);
      rate_sum_high_q <= high_sum(rate_part_high_q, term_high, rate_part_low_q[LOW_W]);
    end
    if (step_q[7]) begin
      rate_new_q            <= saturate_48(settle_sum(rate_sum_high_q, rate_sum_low_q));
      frequency_part_low_q  <= low_sum(frequency_low, term_low);
      frequency_part_high_q <= high_sum(frequency_high, term_high, 1'b0);
    end
    if (step_q[8]) begin
      frequency_loop_low_q <= low_sum(frequency_part_low_q[LOW_W-1:0], term_low);
      frequency_loop_high_q <= high_sum(
          frequency_part_high_q, term_high, frequency_part_low_q[LOW_W]
      );
    end
    if (step_q[9]) begin
      frequency_sum_low_q <= low_sum(frequency_loop_low_q[LOW_W-1:0], rate_new_low);
      frequency_sum_high_q <= high_sum(
          frequency_loop_high_q, rate_new_high, frequency_loop_low_q[LOW_W]
      );
      proportional_q <= term_q;
    end
    if (step_q[10]) begin
      frequency_new_q <= saturate_48(settle_sum(frequency_sum_high_q, frequency_sum_low_q));
    end
    if (step_q[11]) begin
      output_low_q  <= {2'b00, frequency_new_low} + {2'b00, proportional_low} + (LOW_W + 2)'(32768);
      output_high_q <= high_sum(frequency_new_high, proportional_high, 1'b0);
    end
    if (step_q[12]) begin
      carrier_wide <= {output_sum[EXACT_W-1], output_sum[EXACT_W-1:16]};
    end
    if (step_q[13]) begin
      if (carrier_wide > 35'sh0_7FFF_FFFF) begin
        carrier_rate <= 32'h7FFF_FFFF;
      end else if (carrier_wide < -35'sh0_8000_0000) begin
        carrier_rate <= 32'h8000_0000;
      end else begin
        carrier_rate <= 32'(carrier_wide);
      end
    end
  end

  // ==========================================================================
  // Code loop and aiding
  // ==========================================================================

  localparam int AIDING_HIGH_W = ACC_W48 - LOW_W;
  localparam int CODE_HIGH_W = EXACT_W + 1 - LOW_W;

  half_t                           code_low;
  high_t                           code_high;
  half_t                           code_new_low;
  high_t                           code_new_high;
  half_t                           dll_term_low;
  high_t                           dll_term_high;

  low_t                            code_sum_low_q;
  high_t                           code_sum_high_q;
  wide_t                           code_new_q;
  wide_t                           dll_term_q;
  low_t                            code_part_low_q;
  high_t                           code_part_high_q;
  exact_t                          code_part_q;
  low_t                            aiding_low_q;
  logic        [AIDING_HIGH_W-1:0] aiding_high_q;
  low_t                            aiding_sum_low_q;
  logic        [AIDING_HIGH_W-1:0] aiding_sum_high_q;
  wide_t                           aiding_sum;
  logic        [          LOW_W:0] code_low_q;
  logic signed [        EXACT_W:0] code_sum;
  logic        [          LOW_W:0] seed_low_q;
  logic signed [     ACC_W48-14:0] code_wide;
  exact_t                          seed_sum_q;
  wide_t                           seed_q;

  assign {code_high, code_low}         = exact_t'(code_q);
  assign {code_new_high, code_new_low} = exact_t'(code_new_q);
  assign {dll_term_high, dll_term_low} = exact_t'(dll_term_q);
  assign aiding_sum                    = {aiding_sum_high_q, aiding_sum_low_q[LOW_W-1:0]};

  // u + 2^15 and the seed are added in two halves on consecutive steps. The
  // aiding sum carries the rounding constant of u, so the seed takes it too.
  logic [EXACT_W:0] code_addend;
  logic [EXACT_W:0] aiding_addend;
  logic [EXACT_W:0] seed_addend;
  logic [EXACT_W:0] aiding_inverse;

  assign code_addend = (EXACT_W + 1)'(code_part_q);
  assign aiding_addend = (EXACT_W + 1)'(aiding_sum);
  assign seed_addend = (EXACT_W + 1)'({1'b0, seed_code_q, 16'h8000});
  assign aiding_inverse = ~aiding_addend;

  assign code_sum = {
    code_addend[EXACT_W:LOW_W] + aiding_addend[EXACT_W:LOW_W] + CODE_HIGH_W'(code_low_q[LOW_W]),
    code_low_q[LOW_W-1:0]
  };

  always_ff @(posedge clk) begin
    if (step_q[10]) begin
      code_sum_low_q  <= low_difference(code_low, term_low);
      code_sum_high_q <= code_high - term_high;
    end
    if (step_q[11]) begin
      code_new_q <= saturate_48(settle_difference(code_sum_high_q, code_sum_low_q));
      dll_term_q <= term_q;
    end
    if (step_q[12]) begin
      code_part_low_q  <= low_difference(code_new_low, dll_term_low);
      code_part_high_q <= code_new_high - dll_term_high;
    end
    if (step_q[13]) begin
      code_part_q <= settle_difference(code_part_high_q, code_part_low_q);
    end

    // A(Rc) + 2^15 from its four partial products
    if (step_q[19]) begin
      aiding_low_q  <= low_t'(term_q[31:16]) + low_t'(32768);
      aiding_high_q <= '0;
    end
    if (step_q[20] || step_q[21]) begin
      aiding_low_q <= low_sum(aiding_low_q[LOW_W-1:0], term_q[LOW_W-1:0]);
      aiding_high_q <= aiding_high_q + term_q[ACC_W48-1:LOW_W] +
          AIDING_HIGH_W'(aiding_low_q[LOW_W]);
    end
    if (step_q[22]) begin
      aiding_sum_low_q <= low_sum(aiding_low_q[LOW_W-1:0], {term_q[LOW_W-17:0], 16'd0});
      aiding_sum_high_q <= aiding_high_q + term_q[ACC_W48-17:LOW_W-16] +
          AIDING_HIGH_W'(aiding_low_q[LOW_W]);
    end
    if (step_q[23]) begin
      aiding_sum_high_q <= aiding_sum_high_q + AIDING_HIGH_W'(aiding_sum_low_q[LOW_W]);
    end

    if (step_q[23]) begin
      code_low_q <= low_sum(code_addend[LOW_W-1:0], aiding_addend[LOW_W-1:0]);
      seed_low_q <= {1'b0, seed_addend[LOW_W-1:0]} + {1'b0, aiding_inverse[LOW_W-1:0]} +
          (LOW_W + 1)'(1);
    end
    if (step_q[24]) begin
      code_wide <= (ACC_W48 - 13)'(code_sum >>> 16);
      seed_sum_q <= exact_t'({
        seed_addend[EXACT_W:LOW_W] + aiding_inverse[EXACT_W:LOW_W] +
            CODE_HIGH_W'(seed_low_q[LOW_W]),
        seed_low_q[LOW_W-1:0]
      });
    end
    if (step_q[25]) begin
      seed_q <= saturate_48(seed_sum_q);
    end
    if (step_q[25]) begin
      if (code_wide < 0) begin
        code_rate <= '0;
      end else if (code_wide > $signed({3'b000, rate_max_q})) begin
        code_rate <= rate_max_q;
      end else begin
        code_rate <= 32'(code_wide);
      end
    end
  end

  // ==========================================================================
  // New accumulators
  // ==========================================================================

  always_comb begin
    frequency      = frequency_q;
    frequency_rate = frequency_rate_q;
    code           = code_q;
    case (op_q)
      OP_DUMP: begin
        if (tracking_q) begin
          frequency      = frequency_new_q;
          frequency_rate = rate_new_q;
          code           = code_new_q;
        end
      end
      OP_START: begin
        frequency      = {seed_carrier_q, 16'd0};
        frequency_rate = '0;
        code           = seed_q;
      end
      OP_CARRIER: begin
        frequency      = {seed_carrier_q, 16'd0};
        frequency_rate = '0;
      end
      OP_CODE: begin
        code = seed_q;
      end
      default: begin
      end
    endcase
  end

endmodule
