// ============================================================================
// kg_acq_power.sv : squared magnitude of the inverse transform
// ============================================================================

module kg_acq_power
  import kg_pkg::*;
  import kg_acq_accum_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    kg_if_acq_frame.sink frame,

    output logic                        out_valid,
    output logic                        out_first,
    output logic                        out_last,
    output logic                        out_train,
    output logic        [ACQ_EXP_W-1:0] out_exponent,
    output logic                        out_saturated,
    output power_pair_t                 out_power
);

  localparam int STAGES = 6;
  localparam int SUM_LOW_W = POWER_W / 2;
  localparam int SUM_HIGH_W = POWER_W - SUM_LOW_W;
  localparam int HALF_W = ACQ_DATA_W / 2;
  localparam int HIGH_W = HALF_W + ACQ_DATA_W;
  localparam int LOW_W = HALF_W + 1 + ACQ_DATA_W;

  typedef struct packed {
    logic                 first;
    logic                 last;
    logic                 train;
    logic [ACQ_EXP_W-1:0] exponent;
    logic                 saturated;
  } frame_info_t;

  // ==========================================================================
  // Frame fields, six stages
  // ==========================================================================

  logic        [STAGES-1:0] valid_q;
  frame_info_t              info_q  [STAGES];
  frame_info_t              info_in;

  // The power of a point is its amplitude squared, so its exponent doubles
  always_comb begin
    info_in           = '0;
    info_in.first     = frame.first;
    info_in.last      = frame.last;
    info_in.train     = frame.train;
    info_in.exponent  = ACQ_EXP_W'({frame.exponent, 1'b0});
    info_in.saturated = frame.last && frame.saturated;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], frame.valid};
    end
  end

  always_ff @(posedge clk) begin
    info_q[0] <= info_in;
    for (int stage = 1; stage < STAGES; stage++) begin
      info_q[stage] <= info_q[stage-1];
    end
  end

  // ==========================================================================
  // Squares, three stages
  // ==========================================================================

  // Each component splits into a signed upper byte and an unsigned lower
  // byte. The first stage forms the byte products, the second the products
  // of each byte with the whole component, and the third the square.
  typedef logic signed [HIGH_W-1:0] high_t;
  typedef logic signed [LOW_W-1:0] low_t;
  typedef logic signed [2*HALF_W+1:0] byte_product_t;

  byte_product_t [           1:0][1:0] upper_upper_q;
  byte_product_t [           1:0][1:0] upper_lower_q;
  byte_product_t [           1:0][1:0] lower_upper_q;
  byte_product_t [           1:0][1:0] lower_lower_q;
  high_t         [           1:0][1:0] high_q;
  low_t          [           1:0][1:0] low_q;

  // Operands are registered once per byte product, so the transform output
  // register drives only these copies. The copies carry dont_touch so that
  // synthesis keeps them apart.
  (* dont_touch = "true" *)logic signed   [ACQ_DATA_W-1:0]      operand_q     [2][2][4];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int copy = 0; copy < 4; copy++) begin
        operand_q[lane][0][copy] <= frame.sample[lane].i;
        operand_q[lane][1][copy] <= frame.sample[lane].q;
      end
    end
  end

  function automatic byte_product_t upper_byte(input logic [HALF_W-1:0] bits);
    return byte_product_t'($signed(bits));
  endfunction

  function automatic byte_product_t lower_byte(input logic [HALF_W-1:0] bits);
    return byte_product_t'($signed({1'b0, bits}));
  endfunction

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int part = 0; part < 2; part++) begin
        logic [HALF_W-1:0] upper[4];
        logic [HALF_W-1:0] lower[4];
        for (int copy = 0; copy < 4; copy++) begin
          upper[copy] = operand_q[lane][part][copy][ACQ_DATA_W-1:HALF_W];
          lower[copy] = operand_q[lane][part][copy][HALF_W-1:0];
        end
        upper_upper_q[lane][part] <= upper_byte(upper[0]) * upper_byte(upper[0]);
        upper_lower_q[lane][part] <= upper_byte(upper[1]) * lower_byte(lower[1]);
        lower_upper_q[lane][part] <= lower_byte(lower[2]) * upper_byte(upper[2]);
        lower_lower_q[lane][part] <= lower_byte(lower[3]) * lower_byte(lower[3]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int part = 0; part < 2; part++) begin
        high_q[lane][part] <= (HIGH_W'(upper_upper_q[lane][part]) <<< HALF_W) +
            HIGH_W'(upper_lower_q[lane][part]);
        low_q[lane][part] <= (LOW_W'(lower_upper_q[lane][part]) <<< HALF_W) +
            LOW_W'(lower_lower_q[lane][part]);
      end
    end
  end

  logic [1:0][1:0][ SUM_LOW_W-1:0] square_low_q;
  logic [1:0][1:0]                 square_carry_q;
  logic [1:0][1:0][SUM_HIGH_W-1:0] high_term_q;
  logic [1:0][1:0][SUM_HIGH_W-1:0] low_term_q;

  // The square is carry-split like the sum below. Its upper half is added
  // in the next stage, beside the low halves of the sum.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int part = 0; part < 2; part++) begin
        power_t               high_term;
        power_t               low_term;
        logic   [SUM_LOW_W:0] low_sum;
        high_term = POWER_W'(high_q[lane][part]) <<< HALF_W;
        low_term  = POWER_W'(low_q[lane][part]);
        low_sum   = {1'b0, high_term[SUM_LOW_W-1:0]} + {1'b0, low_term[SUM_LOW_W-1:0]};
        square_low_q[lane][part]   <= low_sum[SUM_LOW_W-1:0];
        square_carry_q[lane][part] <= low_sum[SUM_LOW_W];
        high_term_q[lane][part]    <= high_term[POWER_W-1:SUM_LOW_W];
        low_term_q[lane][part]     <= low_term[POWER_W-1:SUM_LOW_W];
      end
    end
  end

  // ==========================================================================
  // Sum of squares
  // ==========================================================================

  // Carry-split: the high halves add the carry of the low halves one cycle
  // later.
  logic        [1:0][ SUM_LOW_W-1:0] sum_low_q;
  logic        [1:0]                 sum_carry_q;
  logic        [1:0][SUM_HIGH_W-1:0] square_high_q[2];
  power_pair_t                       power_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      logic [SUM_LOW_W:0] low_sum;
      low_sum = {1'b0, square_low_q[lane][0]} + {1'b0, square_low_q[lane][1]};
      sum_low_q[lane]   <= low_sum[SUM_LOW_W-1:0];
      sum_carry_q[lane] <= low_sum[SUM_LOW_W];
      for (int part = 0; part < 2; part++) begin
        square_high_q[lane][part] <= high_term_q[lane][part] + low_term_q[lane][part] +
            SUM_HIGH_W'(square_carry_q[lane][part]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      power_q[lane] <= {
        square_high_q[lane][0] + square_high_q[lane][1] + SUM_HIGH_W'(sum_carry_q[lane]),
        sum_low_q[lane]
      };
    end
  end

  assign out_valid     = valid_q[STAGES-1];
  assign out_first     = info_q[STAGES-1].first;
  assign out_last      = info_q[STAGES-1].last;
  assign out_train     = info_q[STAGES-1].train;
  assign out_exponent  = info_q[STAGES-1].exponent;
  assign out_saturated = info_q[STAGES-1].saturated;
  assign out_power     = power_q;

endmodule
