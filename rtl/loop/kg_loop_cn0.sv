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

  localparam int STEPS = 16;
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

  logic [            6:0] length;
  logic [            4:0] shift;
  logic [MAGNITUDE_W-1:0] shifted_q;
  logic                   round_q;
  logic [        Q_W-1:0] q_q;

  logic [           63:0] magnitude_wide;

  assign magnitude_wide = 64'(magnitude_q);
  assign length = bit_length(magnitude_wide);

  always_comb begin
    if (count_q != '0) begin
      shift = shift_q;
    end else if (length > 7'(Q_FIRST_W)) begin
      shift = 5'(length - 7'(Q_FIRST_W));
    end else begin
      shift = '0;
    end
  end

  // floor((M + 2^(g-1)) / 2^g) is formed as floor(M / 2^g) plus bit g - 1
  // of M, so no wide add sits in front of the limit.
  always_ff @(posedge clk) begin
    if (step_q[0]) begin
      window_shift <= shift;
    end
    if (step_q[1]) begin
      shifted_q <= magnitude_q >> window_shift;
      round_q   <= (window_shift != '0) && magnitude_wide[6'(window_shift)-6'd1];
    end
    if (step_q[2]) begin
      if (shifted_q[MAGNITUDE_W-1:Q_W] != '0 || (shifted_q[Q_W-1:0] == Q_W'(Q_MAX) && round_q)) begin
        q_q <= Q_W'(Q_MAX);
      end else begin
        q_q <= shifted_q[Q_W-1:0] + Q_W'(round_q);
      end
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

  localparam int SUM2_LOW_W = 15;

  logic [         SUM2_LOW_W:0] sum2_low_q;
  logic [SUM2_W-SUM2_LOW_W-1:0] sum2_high_q;

  localparam int CHUNK_W = 16;
  localparam int FOURTH_CHUNKS = FOURTH_W / CHUNK_W;
  localparam int SUM4_CHUNKS = (SUM4_W + CHUNK_W - 1) / CHUNK_W;

  logic [      FOURTH_CHUNKS-1:0][CHUNK_W:0] fourth_carry0_q;
  logic [      FOURTH_CHUNKS-1:0][CHUNK_W:0] fourth_carry1_q;
  logic [        SUM4_CHUNKS-1:0][CHUNK_W:0] sum4_carry0_q;
  logic [        SUM4_CHUNKS-1:0][CHUNK_W:0] sum4_carry1_q;
  logic [           FOURTH_W-1:0]            fourth_left;
  logic [           FOURTH_W-1:0]            fourth_right;
  logic [           FOURTH_W-1:0]            fourth_resolved;
  logic [SUM4_CHUNKS*CHUNK_W-1:0]            sum4_left;
  logic [SUM4_CHUNKS*CHUNK_W-1:0]            sum4_right;
  logic [SUM4_CHUNKS*CHUNK_W-1:0]            sum4_resolved;

  assign fourth_left  = {high_square_q, SQUARE_W'(product)};
  assign fourth_right = FOURTH_W'(cross_q) << 13;
  assign sum4_left    = (SUM4_CHUNKS * CHUNK_W)'(sum4_q);
  assign sum4_right   = (SUM4_CHUNKS * CHUNK_W)'(fourth_q);

  // The chunks run past the sum, whose top bits are dropped
  logic unused_sum4;

  assign unused_sum4 = ^sum4_resolved[SUM4_CHUNKS*CHUNK_W-1:SUM4_W];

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

  kg_loop_multiply #(
      .WIDTH  (16),
      .SPLIT_W(3)
  ) multiply_inst (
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
      sum2_low_q <= {1'b0, sum2_q[SUM2_LOW_W-1:0]} + {1'b0, square_q[SUM2_LOW_W-1:0]};
      sum2_high_q <= sum2_q[SUM2_W-1:SUM2_LOW_W] + (SUM2_W - SUM2_LOW_W)'(square_q[SQUARE_W-1:SUM2_LOW_W]);
    end
    if (step_q[8]) begin
      sum2 <= {
        sum2_high_q + (SUM2_W - SUM2_LOW_W)'(sum2_low_q[SUM2_LOW_W]), sum2_low_q[SUM2_LOW_W-1:0]
      };
    end
    if (step_q[10]) begin
      high_square_q <= SQUARE_W'(product);
    end
    if (step_q[11]) begin
      cross_q <= (SQUARE_W + 1)'(product);
    end
    if (step_q[12]) begin
      for (int chunk = 0; chunk < FOURTH_CHUNKS; chunk++) begin
        fourth_carry0_q[chunk] <= {1'b0, fourth_left[chunk*CHUNK_W+:CHUNK_W]} +
            {1'b0, fourth_right[chunk*CHUNK_W+:CHUNK_W]};
        fourth_carry1_q[chunk] <= {1'b0, fourth_left[chunk*CHUNK_W+:CHUNK_W]} +
            {1'b0, fourth_right[chunk*CHUNK_W+:CHUNK_W]} + (CHUNK_W + 1)'(1);
      end
    end
    if (step_q[13]) begin
      fourth_q <= fourth_resolved;
    end
    if (step_q[14]) begin
      for (int chunk = 0; chunk < SUM4_CHUNKS; chunk++) begin
        sum4_carry0_q[chunk] <= {1'b0, sum4_left[chunk*CHUNK_W+:CHUNK_W]} +
            {1'b0, sum4_right[chunk*CHUNK_W+:CHUNK_W]};
        sum4_carry1_q[chunk] <= {1'b0, sum4_left[chunk*CHUNK_W+:CHUNK_W]} +
            {1'b0, sum4_right[chunk*CHUNK_W+:CHUNK_W]} + (CHUNK_W + 1)'(1);
      end
    end
    if (step_q[15]) begin
      sum4         <= SUM4_W'(sum4_resolved);
      window_count <= count_q + 1'b1;
    end
  end

  // The fourth power and its sum are added in 16-bit chunks, each for both
  // carries in, and the carries are resolved the step after.
  always_comb begin
    logic carry;
    carry = 1'b0;
    for (int chunk = 0; chunk < FOURTH_CHUNKS; chunk++) begin
      fourth_resolved[chunk*CHUNK_W+:CHUNK_W] = carry ? fourth_carry1_q[chunk][CHUNK_W-1:0] :
          fourth_carry0_q[chunk][CHUNK_W-1:0];
      carry = carry ? fourth_carry1_q[chunk][CHUNK_W] : fourth_carry0_q[chunk][CHUNK_W];
    end
    carry = 1'b0;
    for (int chunk = 0; chunk < SUM4_CHUNKS; chunk++) begin
      sum4_resolved[chunk*CHUNK_W+:CHUNK_W] = carry ? sum4_carry1_q[chunk][CHUNK_W-1:0] :
          sum4_carry0_q[chunk][CHUNK_W-1:0];
      carry = carry ? sum4_carry1_q[chunk][CHUNK_W] : sum4_carry0_q[chunk][CHUNK_W];
    end
  end

  assign close = (window_count == 6'(WINDOW_DUMPS));

endmodule
