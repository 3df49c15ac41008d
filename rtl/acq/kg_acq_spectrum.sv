// ============================================================================
// kg_acq_spectrum.sv : product with the conjugate cached spectrum
// ============================================================================

module kg_acq_spectrum
  import kg_pkg::*;
#(
    parameter  int FFT_MAX_POINTS = DEFAULT_FFT_POINTS,
    localparam int WORD_ADDR_W    = $clog2(FFT_MAX_POINTS / 2)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                   enable,
    input logic [WORD_ADDR_W-1:0] slot_base,
    input logic [  ACQ_EXP_W-1:0] slot_exponent,

    output logic                   read_enable,
    output logic [WORD_ADDR_W-1:0] read_address,
    input  logic [           63:0] read_data,

    kg_if_acq_frame.sink   spectrum,
    kg_if_acq_frame.source product
);

  localparam int STAGES = 6;
  localparam int PAIR_W = ACQ_LOG2_MAX - 1;
  localparam int CODE_POINT_W = 8;
  localparam int HALF_W = ACQ_DATA_W / 2;
  localparam int PARTIAL_W = HALF_W + 1 + CODE_POINT_W;
  localparam int PRODUCT_W = ACQ_DATA_W + CODE_POINT_W;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int PRODUCT_SHIFT = 8;
  localparam logic [ACQ_EXP_W-1:0] PRODUCT_EXPONENT = ACQ_EXP_W'(PRODUCT_SHIFT);

  typedef logic signed [CODE_POINT_W-1:0] code_point_t;

  typedef struct packed {
    logic                       first;
    logic                       last;
    logic                       train;
    logic [ACQ_SIZE_W-1:0]      size_log2;
    logic [ACQ_FRAME_TAG_W-1:0] tag;
    logic [ACQ_EXP_W-1:0]       exponent;
    logic                       saturated;
  } frame_info_t;

  // ==========================================================================
  // Cache read, one word of four points every two cycles
  // ==========================================================================

  logic              take;
  logic [PAIR_W-1:0] cycle_q;
  logic [PAIR_W-1:0] cycle_now;

  assign take      = enable && spectrum.valid;
  assign cycle_now = spectrum.first ? '0 : cycle_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cycle_q <= '0;
    end else if (take) begin
      cycle_q <= cycle_now + 1'b1;
    end
  end

  assign read_enable  = take && !cycle_now[0];
  assign read_address = slot_base + WORD_ADDR_W'(cycle_now >> 1);

  // ==========================================================================
  // Frame fields
  // ==========================================================================

  logic        [STAGES-1:0] valid_q;
  frame_info_t              info_q  [STAGES];
  frame_info_t              info_in;

  // The product stands for X times conj(C) scaled by 2^-8
  always_comb begin
    info_in           = '0;
    info_in.first     = spectrum.first;
    info_in.last      = spectrum.last;
    info_in.train     = spectrum.train;
    info_in.size_log2 = spectrum.size_log2;
    info_in.tag       = spectrum.tag;
    info_in.exponent  = spectrum.exponent + slot_exponent + PRODUCT_EXPONENT;
    info_in.saturated = spectrum.last && spectrum.saturated;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], take};
    end
  end

  always_ff @(posedge clk) begin
    info_q[0] <= info_in;
    for (int stage = 1; stage < STAGES; stage++) begin
      info_q[stage] <= info_q[stage-1];
    end
  end

  // ==========================================================================
  // Operands
  // ==========================================================================

  // Points 0 and 1 of a word go with an even cycle and points 2 and 3 with
  // the odd cycle after it. The cache returns a word two cycles after its
  // read and holds it over the odd cycle.
  acq_pair_t   [           1:0] point_q;
  logic        [           1:0] odd_q;

  // Operands are registered once per product, so that each copy drives one
  // multiplier. The copies carry dont_touch so that synthesis keeps them
  // apart.
  (* dont_touch = "true" *)logic signed [ACQ_DATA_W-1:0] operand_level_q[2][4];
  (* dont_touch = "true" *)code_point_t                  operand_code_q [2][4];

  always_ff @(posedge clk) begin
    point_q <= {point_q[0], spectrum.sample};
    odd_q   <= {odd_q[0], cycle_now[0]};
  end

  always_ff @(posedge clk) begin
    logic [31:0] half_word;
    half_word = odd_q[1] ? read_data[63:32] : read_data[31:0];
    for (int lane = 0; lane < 2; lane++) begin
      for (int term = 0; term < 4; term++) begin
        operand_level_q[lane][term] <= (term == 0 || term == 3) ? point_q[1][lane].i :
            point_q[1][lane].q;
        operand_code_q[lane][term] <= (term == 0 || term == 2) ?
            half_word[16*lane+:CODE_POINT_W] : half_word[16*lane+CODE_POINT_W+:CODE_POINT_W];
      end
    end
  end

  // ==========================================================================
  // Products, two stages
  // ==========================================================================

  // Products per lane: Xi Ci, Xq Cq, Xq Ci, Xi Cq. Each X splits into a
  // signed upper byte and an unsigned lower byte.
  typedef logic signed [PARTIAL_W-1:0] partial_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  partial_t [1:0][3:0] upper_q;
  partial_t [1:0][3:0] lower_q;
  product_t [1:0][3:0] product_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int term = 0; term < 4; term++) begin
        logic signed [ACQ_DATA_W-1:0] level;
        code_point_t                  code;
        level = operand_level_q[lane][term];
        code  = operand_code_q[lane][term];
        upper_q[lane][term] <= partial_t'($signed(level[ACQ_DATA_W-1:HALF_W])) * partial_t'(code);
        lower_q[lane][term] <= partial_t'($signed({1'b0, level[HALF_W-1:0]})) * partial_t'(code);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int term = 0; term < 4; term++) begin
        product_q[lane][term] <= (product_t'(upper_q[lane][term]) <<< HALF_W) +
            product_t'(lower_q[lane][term]);
      end
    end
  end

  // ==========================================================================
  // Sums and rounding
  // ==========================================================================

  localparam logic signed [SUM_W-1:0] ROUNDING = SUM_W'(1 << (PRODUCT_SHIFT - 1));

  acq_pair_t result_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      logic signed [SUM_W-1:0] sum_i;
      logic signed [SUM_W-1:0] sum_q;
      sum_i = SUM_W'(product_q[lane][0]) + SUM_W'(product_q[lane][1]) + ROUNDING;
      sum_q = SUM_W'(product_q[lane][2]) - SUM_W'(product_q[lane][3]) + ROUNDING;
      result_q[lane].i <= ACQ_DATA_W'(sum_i >>> PRODUCT_SHIFT);
      result_q[lane].q <= ACQ_DATA_W'(sum_q >>> PRODUCT_SHIFT);
    end
  end

  // ==========================================================================
  // Output frame
  // ==========================================================================

  assign product.valid     = valid_q[STAGES-1];
  assign product.first     = info_q[STAGES-1].first;
  assign product.last      = info_q[STAGES-1].last;
  assign product.train     = info_q[STAGES-1].train;
  assign product.size_log2 = info_q[STAGES-1].size_log2;
  assign product.tag       = info_q[STAGES-1].tag;
  assign product.exponent  = info_q[STAGES-1].exponent;
  assign product.saturated = info_q[STAGES-1].saturated;
  assign product.sample    = result_q;

endmodule
