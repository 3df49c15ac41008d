// ============================================================================
// kg_loop_cn0.sv : C/N0 window sums and phase-lock detector
// ============================================================================

module kg_loop_cn0
  import kg_pkg::*;
  import kg_loop_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                          start,
    input loop_job_t                     job,
    input logic signed [    PHASE_W-1:0] phase,
    input logic        [MAGNITUDE_W-1:0] magnitude_prompt,

    output logic [      15:0] lock_metric,
    output logic              phase_lock,
    output logic [       5:0] window_count,
    output logic [       4:0] window_shift,
    output logic [SUM2_W-1:0] sum2,
    output logic [SUM4_W-1:0] sum4,
    output logic              close
);

  localparam int STEPS = 14;
  localparam int ROUND_W = MAGNITUDE_W + 1;
  localparam int Q_W = 12;
  localparam int SQUARE_W = 2 * Q_W;
  localparam int FOURTH_W = 2 * SQUARE_W;

  // ==========================================================================
  // Operands
  // ==========================================================================

  logic        [MAGNITUDE_W-1:0] magnitude_q;
  logic        [    PHASE_W-1:0] error_q;
  logic        [           15:0] metric_q;
  logic        [            7:0] lock_threshold_q;
  logic        [            5:0] count_q;
  logic        [            4:0] shift_q;
  logic        [     SUM2_W-1:0] sum2_q;
  logic        [     SUM4_W-1:0] sum4_q;
  logic signed [    PHASE_W-1:0] pll;

  assign pll = pll_error(phase, job.state.data_enable);

  always_ff @(posedge clk) begin
    if (start) begin
      magnitude_q      <= magnitude_prompt;
      error_q          <= pll[PHASE_W-1] ? -pll : pll;
      metric_q         <= job.state.lock_metric;
      lock_threshold_q <= job.coef[COEF_K1][31:24];
      count_q          <= job.state.window_count;
      shift_q          <= job.state.window_shift;
      sum2_q           <= job.state.sum2;
      sum4_q           <= job.state.sum4;
    end
  end

  logic [STEPS-1:0] step_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[STEPS-2:0], start};
    end
  end

  // ==========================================================================
  // Phase-lock detector
  // ==========================================================================

  logic signed [16:0] metric_step_q;

  always_ff @(posedge clk) begin
    if (step_q[0]) begin
      metric_step_q <= $signed({1'b0, error_q}) - $signed({1'b0, metric_q});
    end
    if (step_q[1]) begin
      lock_metric <= 16'($signed({1'b0, metric_q}) + (metric_step_q >>> 4));
    end
    if (step_q[2]) begin
      phase_lock <= {1'b0, lock_metric} < 17'({lock_threshold_q, 6'd0});
    end
  end

  // ==========================================================================
  // Prompt magnitude, scaled to 12 bits
  // ==========================================================================

  logic [        6:0] length;
  logic [        4:0] shift;
  logic [ROUND_W-1:0] half_q;
  logic [ROUND_W-1:0] rounded_q;
  logic [ROUND_W-1:0] scaled;
  logic [    Q_W-1:0] q_q;

  assign length = bit_length(64'(magnitude_q));
  assign scaled = rounded_q >> window_shift;

  always_comb begin
    if (count_q != '0) begin
      shift = shift_q;
    end else if (length > 7'(Q_FIRST_W)) begin
      shift = 5'(length - 7'(Q_FIRST_W));
    end else begin
      shift = '0;
    end
  end

  // The rounding bit is decoded with the shift, so the add that follows
  // has no shifter in front of it.
  always_ff @(posedge clk) begin
    if (step_q[0]) begin
      window_shift <= shift;
      half_q       <= (shift != '0) ? ROUND_W'(1) << (shift - 1'b1) : '0;
    end
    if (step_q[1]) begin
      rounded_q <= ROUND_W'(magnitude_q) + half_q;
    end
    if (step_q[2]) begin
      q_q <= (scaled > ROUND_W'(Q_MAX)) ? Q_W'(Q_MAX) : Q_W'(scaled);
    end
  end

  // ==========================================================================
  // Square and fourth power
  // ==========================================================================

  logic signed [    MUL_W-1:0] multiplicand;
  logic signed [    MUL_W-1:0] multiplier;
  logic signed [PRODUCT_W-1:0] product;
  logic        [ SQUARE_W-1:0] square_q;
  logic        [ FOURTH_W-1:0] fourth_q;
  logic        [ SQUARE_W-1:0] high_square_q;
  logic        [   SQUARE_W:0] cross_q;

  // The square is split into 12-bit halves, whose three products make the
  // fourth power. The high and low squares do not overlap, so one sum adds
  // the cross product.
  always_comb begin
    multiplicand = '0;
    multiplier   = '0;
    if (step_q[3]) begin
      multiplicand = MUL_W'(q_q);
      multiplier   = MUL_W'(q_q);
    end
    if (step_q[7]) begin
      multiplicand = MUL_W'(square_q[SQUARE_W-1:Q_W]);
      multiplier   = MUL_W'(square_q[SQUARE_W-1:Q_W]);
    end
    if (step_q[8]) begin
      multiplicand = MUL_W'(square_q[SQUARE_W-1:Q_W]);
      multiplier   = MUL_W'(square_q[Q_W-1:0]);
    end
    if (step_q[9]) begin
      multiplicand = MUL_W'(square_q[Q_W-1:0]);
      multiplier   = MUL_W'(square_q[Q_W-1:0]);
    end
  end

  kg_loop_multiply multiply_inst (
      .clk    (clk),
      .a      (multiplicand),
      .b      (multiplier),
      .product(product)
  );

  always_ff @(posedge clk) begin
    if (step_q[6]) begin
      square_q <= SQUARE_W'(product);
    end
    if (step_q[7]) begin
      sum2 <= sum2_q + SUM2_W'(square_q);
    end
    if (step_q[10]) begin
      high_square_q <= SQUARE_W'(product);
    end
    if (step_q[11]) begin
      cross_q <= (SQUARE_W + 1)'(product);
    end
    if (step_q[12]) begin
      fourth_q <= {high_square_q, SQUARE_W'(product)} + (FOURTH_W'(cross_q) << 13);
    end
    if (step_q[13]) begin
      sum4         <= sum4_q + SUM4_W'(fourth_q);
      window_count <= count_q + 1'b1;
    end
  end

  assign close = (window_count == 6'(WINDOW_DUMPS));

endmodule
