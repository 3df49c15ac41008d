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

  typedef logic signed [ACC_W48-1:0] wide_t;
  typedef logic signed [ACC_W48+1:0] exact_t;

  // ==========================================================================
  // Operands
  // ==========================================================================

  loop_op_e                                op_q;
  logic                                    aiding_negate_q;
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
      aiding_negate_q <= job.op != OP_DUMP;
      tracking_q <= job.op == OP_DUMP && job.mode == LOOP_TRACKING;
      pll_q <= pll_error(phase, job.state.data_enable);
      fll_q <= fll_error(phase, job.state.phase, job.state.phase_valid, job.state.data_enable);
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

  // The early-minus-late quotient arrives a cycle after the job
  always_ff @(posedge clk) begin
    if (step_q[0]) begin
      dll_q <= early_late;
    end
  end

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

  // A product leaves the multiplier three steps after its issue, is shifted
  // then and has its rounding bit added the step after that. The bit below
  // the shift is the rounding, since floor((p + 2^(s-1)) / 2^s) equals
  // floor(p / 2^s) + p[s-1].
  logic        [          4:0]      shift_issue_q;
  logic        [          4:0]      shift_operand_q;
  logic        [          4:0]      shift_product_q;
  logic signed [PRODUCT_W-1:0]      shifted_q;
  logic                             round_q;
  wide_t                            term_q;
  logic        [         63:0]      product_wide;
  logic        [PRODUCT_W-1:0]      aiding_term_q;

  // The sign of an aiding product fills the upper chunks of the first three
  // aiding sums, so each of those sums has four copies, one for every group
  // of its sign bits. dont_touch keeps synthesis from merging the copies
  // back into one flop.
  (* dont_touch = "true" *)
  logic        [          2:0][3:0] aiding_sign_q;

  assign product_wide = 64'(product);

  always_ff @(posedge clk) begin
    shift_issue_q   <= shift;
    shift_operand_q <= shift_issue_q;
    shift_product_q <= shift_operand_q;
    shifted_q       <= product >>> shift_product_q;
    round_q         <= (shift_product_q != '0) && product_wide[6'(shift_product_q)-6'd1];
    term_q          <= ACC_W48'(shifted_q) + ACC_W48'(round_q);
    aiding_term_q   <= aiding_negate_q ? ~shifted_q : shifted_q;
    aiding_sign_q   <= {12{aiding_negate_q ^ shifted_q[PRODUCT_W-1]}};
  end

  // ==========================================================================
  // Carrier loop
  // ==========================================================================

  // Sums are formed in 50 bits and limited to 48 once they are complete. A
  // sum in progress is kept in three chunks, the lower two with their carry
  // out still to be added to the chunk above, so each term costs one add of
  // at most 17 bits per chunk. The carries are taken in the step that
  // completes the sum.
  localparam int EXACT_W = ACC_W48 + 2;
  localparam int LOW_W = 17;
  localparam int MID_W = 17;
  localparam int HIGH_W = EXACT_W - LOW_W - MID_W;

  typedef struct packed {
    logic [HIGH_W-1:0] high;
    logic [MID_W:0]    mid;
    logic [LOW_W:0]    low;
  } split_t;

  function automatic split_t split_of(input exact_t value);
    split_t result;
    result.low  = {1'b0, value[LOW_W-1:0]};
    result.mid  = {1'b0, value[LOW_W+:MID_W]};
    result.high = value[EXACT_W-1-:HIGH_W];
    return result;
  endfunction

  function automatic split_t split_add_carry(input split_t sum, input exact_t operand,
                                             input logic carry);
    split_t result;
    result.low = {1'b0, sum.low[LOW_W-1:0]} + {1'b0, operand[LOW_W-1:0]} + (LOW_W + 1)'(carry);
    result.mid  = {1'b0, sum.mid[MID_W-1:0]} + {1'b0, operand[LOW_W+:MID_W]} +
        (MID_W + 1)'(sum.low[LOW_W]);
    result.high = sum.high + operand[EXACT_W-1-:HIGH_W] + HIGH_W'(sum.mid[MID_W]);
    return result;
  endfunction

  // sum + value, or sum - value as the sum with the complement and a carry
  function automatic split_t split_add(input split_t sum, input exact_t value, input logic negate);
    return split_add_carry(sum, negate ? ~value : value, negate);
  endfunction

  // The carry out of the middle chunk is found from its bits, beside its
  // increment, and picks one of two high chunks, so the increments do not
  // run one after the other. The pick can be left to the next step.
  typedef struct packed {
    logic              mid_carry;
    logic [HIGH_W-1:0] high_carry1;
    logic [HIGH_W-1:0] high_carry0;
    logic [MID_W-1:0]  mid;
    logic [LOW_W-1:0]  low;
  } settling_t;

  function automatic settling_t settle_chunks(input split_t sum);
    settling_t result;
    result.mid         = sum.mid[MID_W-1:0] + MID_W'(sum.low[LOW_W]);
    result.mid_carry   = sum.low[LOW_W] && (sum.mid[MID_W-1:0] == '1);
    result.high_carry0 = sum.high + HIGH_W'(sum.mid[MID_W]);
    result.high_carry1 = sum.high + HIGH_W'(sum.mid[MID_W]) + HIGH_W'(1);
    result.low         = sum.low[LOW_W-1:0];
    return result;
  endfunction

  function automatic exact_t settle_pick(input settling_t settling);
    return {
      settling.mid_carry ? settling.high_carry1 : settling.high_carry0, settling.mid, settling.low
    };
  endfunction

  function automatic exact_t settle(input split_t sum);
    return settle_pick(settle_chunks(sum));
  endfunction

  // A settled sum with the sat_48 decision taken, so that the step that
  // uses it only selects
  typedef struct packed {
    logic   above;
    logic   below;
    exact_t value;
  } settled_t;

  function automatic settled_t settle_limit(input split_t sum);
    settled_t result;
    result.value = settle(sum);
    result.above = !result.value[EXACT_W-1] && result.value[EXACT_W-2:ACC_W48-1] != '0;
    result.below = result.value[EXACT_W-1] && result.value[EXACT_W-2:ACC_W48-1] != '1;
    return result;
  endfunction

  function automatic wide_t limit(input settled_t settled);
    if (settled.above) begin
      return {1'b0, {(ACC_W48 - 1) {1'b1}}};
    end
    if (settled.below) begin
      return {1'b1, {(ACC_W48 - 1) {1'b0}}};
    end
    return settled.value[ACC_W48-1:0];
  endfunction

  exact_t term_exact;
  exact_t rate_new_exact;
  exact_t proportional_exact;

  split_t rate_part_q;
  split_t rate_sum_q;
  settled_t rate_settled_q;
  wide_t rate_new_q;
  split_t frequency_part_q;
  split_t frequency_loop_q;
  split_t frequency_sum_q;
  settled_t frequency_settled_q;
  wide_t frequency_saturated;
  wide_t frequency_new_q;
  wide_t proportional_q;
  split_t proportional_round_q;
  split_t output_q;
  exact_t output_sum;
  logic signed [ACC_W48-14:0] carrier_wide;

  assign term_exact          = exact_t'(term_q);
  assign rate_new_exact      = exact_t'(rate_new_q);
  assign proportional_exact  = exact_t'(proportional_q);
  assign output_sum          = settle(output_q);

  // Each sum is settled in one step and limited in the next, the frequency
  // on its way into the output sum.
  assign frequency_saturated = limit(frequency_settled_q);

  always_ff @(posedge clk) begin
    if (step_q[5]) begin
      rate_part_q <= split_add(split_of(exact_t'(frequency_rate_q)), term_exact, 1'b0);
    end
    if (step_q[6]) begin
      rate_sum_q <= split_add(rate_part_q, term_exact, 1'b0);
    end
    if (step_q[7]) begin
      rate_settled_q   <= settle_limit(rate_sum_q);
      frequency_part_q <= split_add(split_of(exact_t'(frequency_q)), term_exact, 1'b0);
    end
    if (step_q[8]) begin
      rate_new_q       <= limit(rate_settled_q);
      frequency_loop_q <= split_add(frequency_part_q, term_exact, 1'b0);
    end
    if (step_q[9]) begin
      frequency_sum_q <= split_add(frequency_loop_q, rate_new_exact, 1'b0);
      proportional_q  <= term_q;
    end

    // o + 2^15, which 50 bits hold because o needs 49
    if (step_q[10]) begin
      frequency_settled_q  <= settle_limit(frequency_sum_q);
      proportional_round_q <= split_add(split_of(proportional_exact), exact_t'(32768), 1'b0);
    end
    if (step_q[11]) begin
      frequency_new_q <= frequency_saturated;
      output_q        <= split_add(proportional_round_q, exact_t'(frequency_saturated), 1'b0);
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

  // A dump forms u + 2^15 = c - T(D1, D) + 2^15 + A(Rc), and a START or
  // CODE_RATE record the seed R 2^16 - A(r), by adding or subtracting the
  // four partial products of A in turn.
  split_t                     code_sum_q;
  settled_t                   code_settled_q;
  wide_t                      code_saturated;
  wide_t                      code_new_q;
  wide_t                      dll_term_q;
  split_t                     code_part_q;
  split_t                     code_round_q;
  split_t                     aiding_base;
  split_t                     aiding_base_q;
  split_t                     aiding_first_q;
  split_t                     aiding_second_q;
  split_t                     aiding_third_q;
  split_t                     aiding_fourth_q;
  settling_t                  aiding_total_q;
  exact_t                     aiding_total;
  logic signed [ACC_W48-14:0] code_wide;
  wide_t                      seed_q;

  function automatic exact_t aiding_operand(input logic [PRODUCT_W-1:0] low,
                                            input logic [3:0] sign);
    return {{4{sign[3]}}, {4{sign[2]}}, {4{sign[1]}}, {4{sign[0]}}, low};
  endfunction

  assign code_saturated = limit(code_settled_q);
  assign aiding_total = settle_pick(aiding_total_q);
  assign aiding_base = aiding_negate_q ? split_of(
      exact_t'({1'b0, seed_code_q, 16'd0})
  ) : code_round_q;

  always_ff @(posedge clk) begin
    if (step_q[10]) begin
      code_sum_q <= split_add(split_of(exact_t'(code_q)), term_exact, 1'b1);
    end
    if (step_q[11]) begin
      code_settled_q <= settle_limit(code_sum_q);
      dll_term_q     <= term_q;
    end
    if (step_q[12]) begin
      code_new_q  <= code_saturated;
      code_part_q <= split_add(split_of(exact_t'(code_saturated)), exact_t'(dll_term_q), 1'b1);
    end
    if (step_q[13]) begin
      code_round_q <= split_add(code_part_q, exact_t'(32768), 1'b0);
    end

    // floor(p0 / 2^16) + p1 + p2 + p3 2^16, from the partial products of
    // the low and high halves of the aiding and the rate. The products are
    // complemented as they leave the shifter, since a seed subtracts them.
    // p0 is not negative, so floor(~p0 / 2^16) is the complement of
    // floor(p0 / 2^16).
    if (step_q[14]) begin
      aiding_base_q <= aiding_base;
    end
    if (step_q[19]) begin
      aiding_first_q <= split_add_carry(
          aiding_base_q,
          {
            {8{aiding_sign_q[0][3]}},
            {8{aiding_sign_q[0][2]}},
            {8{aiding_sign_q[0][1]}},
            {8{aiding_sign_q[0][0]}},
            aiding_term_q[PRODUCT_W-1:16]
          },
          aiding_negate_q
      );
    end
    if (step_q[20]) begin
      aiding_second_q <= split_add_carry(
          aiding_first_q, aiding_operand(aiding_term_q, aiding_sign_q[1]), aiding_negate_q);
    end
    if (step_q[21]) begin
      aiding_third_q <= split_add_carry(
          aiding_second_q, aiding_operand(aiding_term_q, aiding_sign_q[2]), aiding_negate_q);
    end
    if (step_q[22]) begin
      aiding_fourth_q <=
          split_add_carry(aiding_third_q, {aiding_term_q, {16{aiding_negate_q}}}, aiding_negate_q);
    end
    if (step_q[23]) begin
      aiding_total_q <= settle_chunks(aiding_fourth_q);
    end
    if (step_q[24]) begin
      code_wide <= (ACC_W48 - 13)'(aiding_total >>> 16);
      seed_q    <= saturate_48(aiding_total);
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
