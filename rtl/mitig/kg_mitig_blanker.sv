// ============================================================================
// kg_mitig_blanker.sv : pulse blanker and input power of one band
// ============================================================================

module kg_mitig_blanker
  import kg_pkg::*;
#(
    parameter int POWER_W = 32
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            restart,
    input  logic                                            blank_enable,
    input  logic                    [BLANK_THRESHOLD_W-1:0] blank_threshold,
    input  logic                    [     BLANK_HOLD_W-1:0] blank_hold,
           kg_if_band_sample.sink                           sample_in,
           kg_if_band_sample.source                         sample_out,
    output logic                    [          POWER_W-1:0] window_power_in
);

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int SPLIT_W = 7;
  localparam int SQUARE_W = 2 * DFE_W - 1;
  localparam int POWER_SUM_W = SQUARE_W + 1 + $clog2(WINDOW_SAMPLES);
  localparam int POWER_LOW_W = POWER_SUM_W / 2;
  localparam int POWER_HIGH_W = POWER_SUM_W - POWER_LOW_W;
  localparam int SQUARE_HIGH_W = SQUARE_W - POWER_LOW_W;
  localparam int CARRY_W = 2;
  localparam int POWER_SHIFT = $clog2(WINDOW_SAMPLES);
  localparam int WINDOW_LOG2 = $clog2(WINDOW_SAMPLES);

  typedef logic signed [DFE_W-1:0] component_t;
  typedef logic [DFE_W-1:0] magnitude_t;
  typedef logic [BLANK_THRESHOLD_W-1:0] estimate_t;

  function automatic magnitude_t absolute(input component_t value);
    absolute = value[DFE_W-1] ? magnitude_t'(-value) : magnitude_t'(value);
  endfunction

  logic load;
  logic window_last_in;

  // Data registers load on every input, so the restart reaches only the
  // valid flags. A sample in the restart cycle is dropped by those flags.
  assign load           = sample_in.valid;
  assign window_last_in = &sample_in.index[WINDOW_LOG2-1:0];

  // The hold count and the power sums take the clear one cycle late from a
  // flop of their own, so the reset and restart nets carry only the valid
  // bits. The stages behind them are empty in that cycle, so nothing writes
  // or reads these registers before they are zero.
  (* dont_touch = "true" *)
  logic late_clear_q;

  always_ff @(posedge clk) begin
    late_clear_q <= !rst_n || restart;
  end

  // ==========================================================================
  // Settings, taken at a restart or a window boundary
  // ==========================================================================

  logic                         enable_setting;
  logic [BLANK_THRESHOLD_W-1:0] threshold_setting;
  logic [     BLANK_HOLD_W-1:0] hold_setting;
  logic                         stage3_valid;
  logic                         held_window_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_setting    <= 1'b0;
      threshold_setting <= '0;
      hold_setting      <= '0;
    end else if (restart || (stage3_valid && held_window_last)) begin
      enable_setting    <= blank_enable;
      threshold_setting <= blank_threshold;
      hold_setting      <= blank_hold;
    end
  end

  // ==========================================================================
  // Stage 1: magnitudes
  // ==========================================================================

  // The index and flags are held once per sample rather than staged, because
  // samples of a band come at least 12 cycles apart and this module holds at
  // most one of them.

  logic       stage1_valid;
  logic       held_first;
  index_t     held_index;
  component_t stage1_i;
  component_t stage1_q;
  magnitude_t stage1_magnitude_i;
  magnitude_t stage1_magnitude_q;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      stage1_valid <= 1'b0;
    end else begin
      stage1_valid <= sample_in.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      held_first         <= sample_in.first;
      held_window_last   <= window_last_in;
      held_index         <= sample_in.index;
      stage1_i           <= sample_in.i;
      stage1_q           <= sample_in.q;
      stage1_magnitude_i <= absolute(sample_in.i);
      stage1_magnitude_q <= absolute(sample_in.q);
    end
  end

  // ==========================================================================
  // Stage 2: larger and smaller magnitude
  // ==========================================================================

  logic       stage2_valid;
  component_t stage2_i;
  component_t stage2_q;
  magnitude_t stage2_larger;
  magnitude_t stage2_smaller;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      stage2_valid <= 1'b0;
    end else begin
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_valid) begin
      stage2_i <= stage1_i;
      stage2_q <= stage1_q;
      if (stage1_magnitude_i > stage1_magnitude_q) begin
        stage2_larger  <= stage1_magnitude_i;
        stage2_smaller <= stage1_magnitude_q;
      end else begin
        stage2_larger  <= stage1_magnitude_q;
        stage2_smaller <= stage1_magnitude_i;
      end
    end
  end

  // ==========================================================================
  // Stage 3: magnitude estimate max + min / 2
  // ==========================================================================

  component_t stage3_i;
  component_t stage3_q;
  estimate_t  stage3_estimate;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      stage3_valid <= 1'b0;
    end else begin
      stage3_valid <= stage2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stage2_valid) begin
      stage3_i        <= stage2_i;
      stage3_q        <= stage2_q;
      stage3_estimate <= estimate_t'(stage2_larger) + (estimate_t'(stage2_smaller) >> 1);
    end
  end

  // ==========================================================================
  // Stage 4: threshold, hold count and zeroing
  // ==========================================================================

  logic [BLANK_HOLD_W-1:0] hold_count;
  logic                    exceed;
  logic                    holding;
  logic                    blank;

  assign exceed  = stage3_estimate > threshold_setting;
  assign holding = hold_count != '0;
  assign blank   = enable_setting && (exceed || holding);

  always_ff @(posedge clk) begin
    if (late_clear_q) begin
      hold_count <= '0;
    end else if (stage3_valid) begin
      if (!enable_setting) begin
        hold_count <= '0;
      end else if (exceed) begin
        hold_count <= hold_setting;
      end else if (holding) begin
        hold_count <= hold_count - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      sample_out.valid <= 1'b0;
    end else begin
      sample_out.valid <= stage3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stage3_valid) begin
      sample_out.first   <= held_first;
      sample_out.index   <= held_index;
      sample_out.i       <= blank ? '0 : stage3_i;
      sample_out.q       <= blank ? '0 : stage3_q;
      sample_out.blanked <= blank;
    end
  end

  // ==========================================================================
  // Input power: squares in two stages
  // ==========================================================================

  // A square is formed from the stage 1 magnitude, split on bit 7, as
  // (a * 2^7 + b)^2 = a^2 * 2^14 + a * b * 2^8 + b^2. Each stage then holds
  // a 7 x 7 product or one add, and the input port reaches no multiplier.
  localparam int HALF_W = DFE_W - SPLIT_W;
  localparam int HALF_PRODUCT_W = 2 * HALF_W;
  localparam int CROSS_SHIFT = SPLIT_W + 1;

  typedef logic [HALF_W-1:0] half_t;
  typedef logic [HALF_PRODUCT_W-1:0] half_product_t;

  function automatic half_product_t half_multiply(input half_t left, input half_t right);
    half_multiply = half_product_t'(left) * half_product_t'(right);
  endfunction

  half_t         upper_i;
  half_t         upper_q;
  half_t         lower_i;
  half_t         lower_q;
  half_product_t upper_square_i;
  half_product_t upper_square_q;
  half_product_t cross_product_i;
  half_product_t cross_product_q;
  half_product_t lower_square_i;
  half_product_t lower_square_q;

  assign upper_i = stage1_magnitude_i[DFE_W-1:SPLIT_W];
  assign upper_q = stage1_magnitude_q[DFE_W-1:SPLIT_W];
  assign lower_i = stage1_magnitude_i[SPLIT_W-1:0];
  assign lower_q = stage1_magnitude_q[SPLIT_W-1:0];

  always_ff @(posedge clk) begin
    if (stage1_valid) begin
      upper_square_i  <= half_multiply(upper_i, upper_i);
      upper_square_q  <= half_multiply(upper_q, upper_q);
      cross_product_i <= half_multiply(upper_i, lower_i);
      cross_product_q <= half_multiply(upper_q, lower_q);
      lower_square_i  <= half_multiply(lower_i, lower_i);
      lower_square_q  <= half_multiply(lower_q, lower_q);
    end
  end

  // The square of -2^13 is 2^26, so the upper square never passes 13 bits
  // and the square fits SQUARE_W unsigned.
  logic [SQUARE_W-1:0] square_i;
  logic [SQUARE_W-1:0] square_q;

  always_ff @(posedge clk) begin
    if (stage2_valid) begin
      square_i <= SQUARE_W'({upper_square_i, lower_square_i})
          + (SQUARE_W'(cross_product_i) << CROSS_SHIFT);
      square_q <= SQUARE_W'({upper_square_q, lower_square_q})
          + (SQUARE_W'(cross_product_q) << CROSS_SHIFT);
    end
  end

  // ==========================================================================
  // Input power: window sum, low half then high half
  // ==========================================================================

  logic                           high_valid;
  logic                           high_window_last;
  logic [            CARRY_W-1:0] carry;
  logic [        POWER_LOW_W-1:0] power_low;
  logic [       POWER_HIGH_W-1:0] power_high;
  logic [      SQUARE_HIGH_W-1:0] square_high_i;
  logic [      SQUARE_HIGH_W-1:0] square_high_q;
  logic [POWER_LOW_W+CARRY_W-1:0] low_sum;
  logic [       POWER_HIGH_W-1:0] high_sum;

  assign low_sum = (POWER_LOW_W + CARRY_W)'(power_low)
      + (POWER_LOW_W + CARRY_W)'(square_i[POWER_LOW_W-1:0])
      + (POWER_LOW_W + CARRY_W)'(square_q[POWER_LOW_W-1:0]);
  assign high_sum = power_high + POWER_HIGH_W'(square_high_i) + POWER_HIGH_W'(square_high_q)
      + POWER_HIGH_W'(carry);

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      high_valid       <= 1'b0;
      high_window_last <= 1'b0;
    end else begin
      high_valid       <= stage3_valid;
      high_window_last <= stage3_valid && held_window_last;
    end
  end

  always_ff @(posedge clk) begin
    if (late_clear_q) begin
      power_low     <= '0;
      carry         <= '0;
      square_high_i <= '0;
      square_high_q <= '0;
    end else if (stage3_valid) begin
      power_low     <= low_sum[POWER_LOW_W-1:0];
      carry         <= low_sum[POWER_LOW_W+:CARRY_W];
      square_high_i <= square_i[SQUARE_W-1:POWER_LOW_W];
      square_high_q <= square_q[SQUARE_W-1:POWER_LOW_W];
    end else if (high_window_last) begin
      power_low <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (late_clear_q) begin
      power_high <= '0;
    end else if (high_valid) begin
      power_high <= high_window_last ? '0 : high_sum;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_power_in <= '0;
    end else if (high_window_last && !restart) begin
      window_power_in <= POWER_W'({high_sum, power_low} >> POWER_SHIFT);
    end
  end

endmodule
