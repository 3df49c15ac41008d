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

  // Sums are formed in 50 bits and limited to 48 once they are complete.
  // Each partial sum has its own register, which keeps operand selects off
  // the adders.
  exact_t                     rate_part_q;
  exact_t                     rate_sum_q;
  wide_t                      rate_new_q;
  exact_t                     frequency_part_q;
  exact_t                     frequency_loop_q;
  exact_t                     frequency_sum_q;
  wide_t                      frequency_new_q;
  wide_t                      proportional_q;
  exact_t                     output_q;
  logic signed [ACC_W48-14:0] carrier_wide;

  always_ff @(posedge clk) begin
    if (step_q[5]) begin
      rate_part_q <= exact_t'(frequency_rate_q) + exact_t'(term_q);
    end
    if (step_q[6]) begin
      rate_sum_q <= rate_part_q + exact_t'(term_q);
    end
    if (step_q[7]) begin
      rate_new_q       <= saturate_48(rate_sum_q);
      frequency_part_q <= exact_t'(frequency_q) + exact_t'(term_q);
    end
    if (step_q[8]) begin
      frequency_loop_q <= frequency_part_q + exact_t'(term_q);
    end
    if (step_q[9]) begin
      frequency_sum_q <= frequency_loop_q + exact_t'(rate_new_q);
      proportional_q  <= term_q;
    end
    if (step_q[10]) begin
      frequency_new_q <= saturate_48(frequency_sum_q);
    end
    if (step_q[11]) begin
      output_q <= exact_t'(frequency_new_q) + exact_t'(proportional_q);
    end
    if (step_q[12]) begin
      carrier_wide <= round_rate(output_q);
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

  localparam int LOW_W = 25;
  localparam int HIGH_W = ACC_W48 + 3 - LOW_W;

  exact_t                     code_sum_q;
  wide_t                      code_new_q;
  wide_t                      dll_term_q;
  exact_t                     code_part_q;
  wide_t                      aiding_sum_q;
  logic        [     LOW_W:0] code_low_q;
  logic        [     LOW_W:0] seed_low_q;
  logic signed [ACC_W48-14:0] code_wide;
  exact_t                     seed_sum_q;
  wide_t                      seed_q;

  // u + 2^15 and the seed are added in two halves on consecutive steps, the
  // rounding constant riding in the low half.
  logic [ACC_W48+2:0] code_addend;
  logic [ACC_W48+2:0] aiding_addend;
  logic [ACC_W48+2:0] seed_addend;
  logic [ACC_W48+2:0] aiding_inverse;

  assign code_addend    = (ACC_W48 + 3)'(code_part_q);
  assign aiding_addend  = (ACC_W48 + 3)'(aiding_sum_q);
  assign seed_addend    = (ACC_W48 + 3)'({1'b0, seed_code_q, 16'd0});
  assign aiding_inverse = ~aiding_addend;

  always_ff @(posedge clk) begin
    if (step_q[10]) begin
      code_sum_q <= exact_t'(code_q) - exact_t'(term_q);
    end
    if (step_q[11]) begin
      code_new_q <= saturate_48(code_sum_q);
      dll_term_q <= term_q;
    end
    if (step_q[12]) begin
      code_part_q <= exact_t'(code_new_q) - exact_t'(dll_term_q);
    end
    if (step_q[19]) begin
      aiding_sum_q <= ACC_W48'(term_q[31:16]);
    end
    if (step_q[20] || step_q[21]) begin
      aiding_sum_q <= aiding_sum_q + term_q;
    end
    if (step_q[22]) begin
      aiding_sum_q <= aiding_sum_q + (term_q <<< 16);
    end
    if (step_q[23]) begin
      code_low_q <= {1'b0, code_addend[LOW_W-1:0]} + {1'b0, aiding_addend[LOW_W-1:0]} +
          (LOW_W + 1)'(32768);
      seed_low_q <= {1'b0, seed_addend[LOW_W-1:0]} + {1'b0, aiding_inverse[LOW_W-1:0]} +
          (LOW_W + 1)'(1);
    end
    if (step_q[24]) begin
      code_wide <= {
        code_addend[ACC_W48+2:LOW_W] + aiding_addend[ACC_W48+2:LOW_W] + HIGH_W'(code_low_q[LOW_W]),
        code_low_q[LOW_W-1:16]
      };
      seed_sum_q <= exact_t'({
        seed_addend[ACC_W48+2:LOW_W] + aiding_inverse[ACC_W48+2:LOW_W] + HIGH_W'(seed_low_q[LOW_W]),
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
