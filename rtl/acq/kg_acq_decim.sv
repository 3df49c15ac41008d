// ============================================================================
// kg_acq_decim.sv : capture mixer and fractional decimator
// ============================================================================

module kg_acq_decim
  import kg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Capture setup, held from clear to the end of the capture
    input logic                        clear,
    input logic [           NCO_W-1:0] mixer,
    input logic [ACQ_DECIM_STEP_W-1:0] step,
    input logic                        raw_source,

    // Input levels, at most one a cycle
    input  logic                             in_valid,
    input  logic signed [ACQ_LEVEL_IN_W-1:0] in_i,
    input  logic signed [ACQ_LEVEL_IN_W-1:0] in_q,
    output logic                             in_closes,

    // Requantized outputs
    output logic                     out_valid,
    output logic signed [CODE_W-1:0] out_i,
    output logic signed [CODE_W-1:0] out_q
);

  localparam int HALF_W = NCO_W / 2;
  localparam int PHASE_W = 6;
  localparam int PRODUCT_W = ACQ_LEVEL_IN_W + TRIG_W;
  localparam int MIXED_W = PRODUCT_W;
  localparam int RESIDUE_W = ACQ_DECIM_STEP_W + 2;
  localparam int SHIFT_W = 4;
  localparam int SHIFT_BASE = 7;
  localparam int STEP_UNIT_BIT = 16;
  localparam logic [RESIDUE_W-1:0] STEP_UNIT = RESIDUE_W'(1 << STEP_UNIT_BIT);
  localparam int CODE_MAX = 7;

  // ==========================================================================
  // Setup
  // ==========================================================================

  logic [    NCO_W-1:0] mixer_q;
  logic [RESIDUE_W-1:0] close_add_q;
  logic [  SHIFT_W-1:0] shift_q;
  logic [  SHIFT_W-1:0] shift;

  // Requantizer shift from the highest set bit of the step
  always_comb begin
    shift = SHIFT_W'(SHIFT_BASE);
    for (int bit_index = STEP_UNIT_BIT; bit_index < ACQ_DECIM_STEP_W; bit_index++) begin
      if (step[bit_index]) begin
        shift = SHIFT_W'(SHIFT_BASE + (bit_index - STEP_UNIT_BIT) / 2);
      end
    end
    shift = shift + SHIFT_W'(raw_source);
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      mixer_q     <= mixer;
      close_add_q <= STEP_UNIT - RESIDUE_W'(step);
      shift_q     <= shift;
    end
  end

  // ==========================================================================
  // Output intervals
  // ==========================================================================

  // The test value is residue + 2^16 - step. An input closes its output when
  // the value is not negative, and the next value adds 2^16 - step after a
  // close and 2^16 otherwise, which keeps one add in the loop.
  //
  // The value is held as an upper part, a lower part of 16 bits and the
  // carry of the lower part not yet added to the upper one, so that no carry
  // runs the full width in one cycle.
  localparam int TEST_LOW_W = STEP_UNIT_BIT;
  localparam int TEST_HIGH_W = RESIDUE_W - TEST_LOW_W;

  logic [TEST_HIGH_W-1:0] test_high_q;
  logic [ TEST_LOW_W-1:0] test_low_q;
  logic                   test_carry_q;
  logic [  RESIDUE_W-1:0] test_add;
  logic [   TEST_LOW_W:0] test_low_sum;
  logic [   TEST_LOW_W:0] start_low_sum;
  logic [  RESIDUE_W-1:0] step_inverse;
  logic                   test_closes;

  // The value stays between 2^16 - step and 2^16, so the upper part plus the
  // pending carry never wraps, and the sign needs no add.
  assign test_closes   = !test_high_q[TEST_HIGH_W-1] || (test_carry_q && test_high_q == '1);
  assign in_closes     = test_closes;

  assign test_add      = test_closes ? close_add_q : STEP_UNIT;
  assign test_low_sum  = {1'b0, test_low_q} + {1'b0, test_add[TEST_LOW_W-1:0]};
  assign step_inverse  = ~RESIDUE_W'(step);
  assign start_low_sum = {1'b0, step_inverse[TEST_LOW_W-1:0]} + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      test_high_q  <= '0;
      test_low_q   <= '0;
      test_carry_q <= 1'b0;
    end else if (clear) begin
      test_high_q  <= STEP_UNIT[RESIDUE_W-1:TEST_LOW_W] + step_inverse[RESIDUE_W-1:TEST_LOW_W];
      test_low_q   <= start_low_sum[TEST_LOW_W-1:0];
      test_carry_q <= start_low_sum[TEST_LOW_W];
    end else if (in_valid) begin
      test_high_q  <= test_high_q + test_add[RESIDUE_W-1:TEST_LOW_W] + TEST_HIGH_W'(test_carry_q);
      test_low_q   <= test_low_sum[TEST_LOW_W-1:0];
      test_carry_q <= test_low_sum[TEST_LOW_W];
    end
  end

  // ==========================================================================
  // Mixer phase
  // ==========================================================================

  // Carry-split NCO: the upper half adds the lower half's carry one cycle
  // later, in step with the sample it belongs to.
  logic [HALF_W-1:0] phase_low_q;
  logic [HALF_W-1:0] phase_high_q;
  logic              carry_q;
  logic [  HALF_W:0] low_sum;

  assign low_sum = {1'b0, phase_low_q} + {1'b0, mixer_q[HALF_W-1:0]};

  logic                             valid_1;
  logic                             closes_1;
  logic signed [ACQ_LEVEL_IN_W-1:0] level_i_1;
  logic signed [ACQ_LEVEL_IN_W-1:0] level_q_1;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      phase_low_q  <= '0;
      phase_high_q <= '0;
      carry_q      <= 1'b0;
      valid_1      <= 1'b0;
    end else begin
      valid_1 <= in_valid;
      carry_q <= in_valid && low_sum[HALF_W];
      if (in_valid) begin
        phase_low_q <= low_sum[HALF_W-1:0];
      end
      if (valid_1) begin
        phase_high_q <= phase_high_q + mixer_q[NCO_W-1:HALF_W] + HALF_W'(carry_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      closes_1  <= test_closes;
      level_i_1 <= in_i;
      level_q_1 <= in_q;
    end
  end

  // ==========================================================================
  // Sine and cosine
  // ==========================================================================

  logic signed [TRIG_W-1:0] cosine;
  logic signed [TRIG_W-1:0] sine;

  kg_dfe_trig #(
      .PHASE_W(PHASE_W)
  ) u_trig (
      .phase_index(phase_high_q[HALF_W-1-:PHASE_W]),
      .cosine     (cosine),
      .sine       (sine)
  );

  logic                             valid_2;
  logic                             closes_2;
  logic signed [ACQ_LEVEL_IN_W-1:0] level_i_2;
  logic signed [ACQ_LEVEL_IN_W-1:0] level_q_2;
  logic signed [        TRIG_W-1:0] cosine_2;
  logic signed [        TRIG_W-1:0] sine_2;

  always_ff @(posedge clk) begin
    if (valid_1) begin
      closes_2  <= closes_1;
      level_i_2 <= level_i_1;
      level_q_2 <= level_q_1;
      cosine_2  <= cosine;
      sine_2    <= sine;
    end
  end

  // ==========================================================================
  // Products, two stages
  // ==========================================================================

  logic                        valid_3;
  logic                        valid_4;
  logic                        valid_5;
  logic                        closes_3;
  logic                        closes_4;
  logic                        closes_5;
  logic signed [PRODUCT_W-1:0] i_cos_3;
  logic signed [PRODUCT_W-1:0] q_sin_3;
  logic signed [PRODUCT_W-1:0] q_cos_3;
  logic signed [PRODUCT_W-1:0] i_sin_3;
  logic signed [PRODUCT_W-1:0] i_cos_4;
  logic signed [PRODUCT_W-1:0] q_sin_4;
  logic signed [PRODUCT_W-1:0] q_cos_4;
  logic signed [PRODUCT_W-1:0] i_sin_4;
  logic signed [  MIXED_W-1:0] mixed_i_5;
  logic signed [  MIXED_W-1:0] mixed_q_5;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_2 <= 1'b0;
      valid_3 <= 1'b0;
      valid_4 <= 1'b0;
      valid_5 <= 1'b0;
    end else begin
      valid_2 <= valid_1;
      valid_3 <= valid_2;
      valid_4 <= valid_3;
      valid_5 <= valid_4;
    end
  end

  always_ff @(posedge clk) begin
    closes_3  <= closes_2;
    i_cos_3   <= level_i_2 * cosine_2;
    q_sin_3   <= level_q_2 * sine_2;
    q_cos_3   <= level_q_2 * cosine_2;
    i_sin_3   <= level_i_2 * sine_2;

    closes_4  <= closes_3;
    i_cos_4   <= i_cos_3;
    q_sin_4   <= q_sin_3;
    q_cos_4   <= q_cos_3;
    i_sin_4   <= i_sin_3;

    closes_5  <= closes_4;
    mixed_i_5 <= i_cos_4 + q_sin_4;
    mixed_q_5 <= q_cos_4 - i_sin_4;
  end

  // ==========================================================================
  // Integrate and dump
  // ==========================================================================

  logic signed [ACQ_SUM_W-1:0] sum_i_q;
  logic signed [ACQ_SUM_W-1:0] sum_q_q;
  logic signed [ACQ_SUM_W-1:0] total_i;
  logic signed [ACQ_SUM_W-1:0] total_q;

  assign total_i = sum_i_q + ACQ_SUM_W'(mixed_i_5);
  assign total_q = sum_q_q + ACQ_SUM_W'(mixed_q_5);

  logic                        dump_6;
  logic signed [ACQ_SUM_W-1:0] dump_i_6;
  logic signed [ACQ_SUM_W-1:0] dump_q_6;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      sum_i_q <= '0;
      sum_q_q <= '0;
      dump_6  <= 1'b0;
    end else begin
      dump_6 <= valid_5 && closes_5;
      if (valid_5) begin
        sum_i_q <= closes_5 ? '0 : total_i;
        sum_q_q <= closes_5 ? '0 : total_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_5 && closes_5) begin
      dump_i_6 <= total_i;
      dump_q_6 <= total_q;
    end
  end

  // ==========================================================================
  // Requantizer
  // ==========================================================================

  logic signed [ACQ_SUM_W-1:0] half_q;
  logic                        round_7;
  logic signed [ACQ_SUM_W-1:0] rounded_i_7;
  logic signed [ACQ_SUM_W-1:0] rounded_q_7;

  // The rounding constant is set up with the shift, off the adder path
  always_ff @(posedge clk) begin
    if (clear) begin
      half_q <= ACQ_SUM_W'(1) <<< (shift - SHIFT_W'(1));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      round_7 <= 1'b0;
    end else begin
      round_7 <= dump_6;
    end
  end

  always_ff @(posedge clk) begin
    if (dump_6) begin
      rounded_i_7 <= dump_i_6 + half_q;
      rounded_q_7 <= dump_q_6 + half_q;
    end
  end

  function automatic logic signed [CODE_W-1:0] saturate(input logic signed [ACQ_SUM_W-1:0] value);
    if (value > ACQ_SUM_W'(CODE_MAX)) begin
      saturate = CODE_W'(CODE_MAX);
    end else if (value < -ACQ_SUM_W'(CODE_MAX)) begin
      saturate = -CODE_W'(CODE_MAX);
    end else begin
      saturate = value[CODE_W-1:0];
    end
  endfunction

  logic signed [ACQ_SUM_W-1:0] shifted_i;
  logic signed [ACQ_SUM_W-1:0] shifted_q;

  assign shifted_i = rounded_i_7 >>> shift_q;
  assign shifted_q = rounded_q_7 >>> shift_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= round_7;
    end
  end

  always_ff @(posedge clk) begin
    if (round_7) begin
      out_i <= saturate(shifted_i);
      out_q <= saturate(shifted_q);
    end
  end

endmodule
