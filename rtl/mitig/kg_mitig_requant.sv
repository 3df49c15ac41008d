// ============================================================================
// kg_mitig_requant.sv : 4-bit requantizer with adaptive scale
// ============================================================================

module kg_mitig_requant
  import kg_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        restart,
    input  logic                                        scale_adaptive,
    input  logic                    [      SCALE_W-1:0] scale,
    input  logic                    [QUANT_COUNT_W-1:0] scale_low,
    input  logic                    [QUANT_COUNT_W-1:0] scale_high,
           kg_if_band_sample.sink                       sample_in,
           kg_if_band_sample.source                     sample_out,
    output logic                    [      SCALE_W-1:0] window_scale
);

  // ==========================================================================
  // Widths and limits
  // ==========================================================================

  localparam int SPLIT_W = 7;
  localparam int SLICE_W = 4;
  localparam int SLICES = SCALE_W / SLICE_W;
  localparam int PART_W = DFE_W - SPLIT_W + SLICE_W + 1;
  localparam int PRODUCT_W = DFE_W + SLICE_W + 1;
  localparam int SUM_W = DFE_W + SCALE_W + 1;
  localparam int LEVEL_W = SUM_W - SCALE_SHIFT;
  localparam int ROUNDING = 1 << (SCALE_SHIFT - 1);
  localparam int LEVEL_MAX = 7;
  localparam int LEVEL_LARGE = 5;
  localparam int LARGE_COUNT_W = QUANT_COUNT_W + 1;
  localparam int SCALE_MAX = (1 << SCALE_W) - 1;
  localparam int STEP_SHIFT = 4;
  localparam int WINDOW_LOG2 = $clog2(WINDOW_SAMPLES);

  typedef logic signed [DFE_W-1:0] component_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [CODE_W-1:0] code_t;
  typedef logic signed [SCALE_W+1:0] wide_scale_t;

  function automatic code_t saturate(input level_t level);
    if (level > level_t'(LEVEL_MAX)) begin
      saturate = code_t'(LEVEL_MAX);
    end else if (level < -level_t'(LEVEL_MAX)) begin
      saturate = -code_t'(LEVEL_MAX);
    end else begin
      saturate = code_t'(level);
    end
  endfunction

  function automatic logic is_large(input code_t code);
    is_large = (code >= code_t'(LEVEL_LARGE)) || (code <= -code_t'(LEVEL_LARGE));
  endfunction

  logic load;

  assign load = sample_in.valid;

  // ==========================================================================
  // Stage 1: partial products of sample halves and scale slices
  // ==========================================================================

  // The sample is split on bit 7 and the scale into 4-bit slices, so that a
  // stage holds only a 7 x 4 product. The index and flags are held once per
  // sample rather than staged, because samples of a band come at least 12
  // cycles apart and this module holds at most one of them.
  localparam int COPIES = 4;
  localparam int COPY_LOW_I = 0;
  localparam int COPY_LOW_Q = 1;
  localparam int COPY_HIGH_I = 2;
  localparam int COPY_HIGH_Q = 3;

  logic   [SCALE_W-1:0] scale_current;
  logic   [SCALE_W-1:0] scale_next;
  logic                 scale_load;
  logic                 stage1_valid;
  logic                 held_first;
  logic                 held_blanked;
  index_t               held_index;
  part_t                low_part_i    [SLICES];
  part_t                low_part_q    [SLICES];
  part_t                high_part_i   [SLICES];
  part_t                high_part_q   [SLICES];
  logic   [SLICE_W-1:0] scale_slice   [COPIES] [SLICES];

  // Each of the four products of a slice reads its own copy of the scale,
  // because one register driving all of them was the slowest net of the
  // band. The copies load with the scale and are kept apart by dont_touch,
  // or synthesis merges them.
  (* dont_touch = "true" *)
  logic   [SCALE_W-1:0] scale_copy    [COPIES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        scale_copy[copy] <= '0;
      end
    end else if (scale_load) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        scale_copy[copy] <= scale_next;
      end
    end
  end

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
      assign scale_slice[copy][slice] = scale_copy[copy][slice*SLICE_W+:SLICE_W];
    end
  end

  function automatic part_t low_part(input logic [SPLIT_W-1:0] half,
                                     input logic [SLICE_W-1:0] slice);
    low_part = part_t'({1'b0, half}) * part_t'({1'b0, slice});
  endfunction

  function automatic part_t high_part(input logic signed [DFE_W-SPLIT_W-1:0] half,
                                      input logic [SLICE_W-1:0] slice);
    high_part = part_t'(half) * part_t'({1'b0, slice});
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      stage1_valid <= 1'b0;
    end else begin
      stage1_valid <= sample_in.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      held_first   <= sample_in.first;
      held_blanked <= sample_in.blanked;
      held_index   <= sample_in.index;
    end
  end

  // The products load on every cycle, so that no enable sits behind the
  // multiplier. Stage 2 reads them only in the cycle after a load.
  always_ff @(posedge clk) begin
    for (int slice = 0; slice < SLICES; slice++) begin
      low_part_i[slice] <= low_part(sample_in.i[SPLIT_W-1:0], scale_slice[COPY_LOW_I][slice]);
      low_part_q[slice] <= low_part(sample_in.q[SPLIT_W-1:0], scale_slice[COPY_LOW_Q][slice]);
      high_part_i[slice] <= high_part(
          sample_in.i[DFE_W-1:SPLIT_W], scale_slice[COPY_HIGH_I][slice]
      );
      high_part_q[slice] <= high_part(
          sample_in.q[DFE_W-1:SPLIT_W], scale_slice[COPY_HIGH_Q][slice]
      );
    end
  end

  // ==========================================================================
  // Stage 2: product of the sample with each scale slice
  // ==========================================================================

  logic     stage2_valid;
  product_t product_i    [SLICES];
  product_t product_q    [SLICES];

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      stage2_valid <= 1'b0;
    end else begin
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_valid) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        product_i[slice] <= (product_t'(high_part_i[slice]) <<< SPLIT_W)
            + product_t'(low_part_i[slice]);
        product_q[slice] <= (product_t'(high_part_q[slice]) <<< SPLIT_W)
            + product_t'(low_part_q[slice]);
      end
    end
  end

  // ==========================================================================
  // Stage 3: sum of slices, rounding and shift
  // ==========================================================================

  logic   stage3_valid;
  level_t level_i;
  level_t level_q;
  sum_t   sum_i;
  sum_t   sum_q;

  always_comb begin
    sum_i = sum_t'(ROUNDING);
    sum_q = sum_t'(ROUNDING);
    for (int slice = 0; slice < SLICES; slice++) begin
      sum_i = sum_i + (sum_t'(product_i[slice]) <<< (slice * SLICE_W));
      sum_q = sum_q + (sum_t'(product_q[slice]) <<< (slice * SLICE_W));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      stage3_valid <= 1'b0;
    end else begin
      stage3_valid <= stage2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stage2_valid) begin
      level_i <= level_t'(sum_i >>> SCALE_SHIFT);
      level_q <= level_t'(sum_q >>> SCALE_SHIFT);
    end
  end

  // ==========================================================================
  // Stage 4: saturation to -7 .. +7
  // ==========================================================================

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
      sample_out.blanked <= held_blanked;
      sample_out.index   <= held_index;
      sample_out.i       <= saturate(level_i);
      sample_out.q       <= saturate(level_q);
    end
  end

  // ==========================================================================
  // Large-level count of the window
  // ==========================================================================

  logic                     adaptive_setting;
  logic [QUANT_COUNT_W-1:0] low_setting;
  logic [QUANT_COUNT_W-1:0] high_setting;
  logic                     output_accept;
  logic                     output_window_last;
  logic                     large_i;
  logic                     large_q;
  logic [LARGE_COUNT_W-1:0] large_count;
  logic [LARGE_COUNT_W-1:0] large_count_next;
  logic                     adapt_pending;
  logic                     too_many;
  logic                     too_few;

  assign output_accept = sample_out.valid && !restart;
  assign output_window_last = &sample_out.index[WINDOW_LOG2-1:0];
  assign large_i = is_large(sample_out.i);
  assign large_q = is_large(sample_out.q);
  assign large_count_next = large_count + LARGE_COUNT_W'(large_i) + LARGE_COUNT_W'(large_q);

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      large_count   <= '0;
      adapt_pending <= 1'b0;
      too_many      <= 1'b0;
      too_few       <= 1'b0;
    end else begin
      adapt_pending <= output_accept && output_window_last;
      if (output_accept) begin
        large_count <= output_window_last ? '0 : large_count_next;
        too_many    <= large_count_next > LARGE_COUNT_W'(high_setting);
        too_few     <= large_count_next < LARGE_COUNT_W'(low_setting);
      end
    end
  end

  // ==========================================================================
  // Scale update at the window end
  // ==========================================================================

  wide_scale_t               step;
  wide_scale_t               scale_down;
  wide_scale_t               scale_up;
  logic        [SCALE_W-1:0] scale_adapted;

  assign step       = wide_scale_t'(scale_current[SCALE_W-1:STEP_SHIFT]) | wide_scale_t'(1);
  assign scale_down = wide_scale_t'(scale_current) - step;
  assign scale_up   = wide_scale_t'(scale_current) + step;

  always_comb begin
    if (too_many) begin
      scale_adapted = (scale_down < wide_scale_t'(1)) ? SCALE_W'(1) : scale_down[SCALE_W-1:0];
    end else if (too_few) begin
      scale_adapted = (scale_up > wide_scale_t'(SCALE_MAX)) ? SCALE_W'(SCALE_MAX) : scale_up[SCALE_W-1:0];
    end else begin
      scale_adapted = scale_current;
    end
  end

  assign scale_load = restart || adapt_pending;
  assign scale_next = (restart || !adaptive_setting) ? scale : scale_adapted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_current    <= '0;
      adaptive_setting <= 1'b0;
      low_setting      <= '0;
      high_setting     <= '0;
    end else if (scale_load) begin
      scale_current    <= scale_next;
      adaptive_setting <= scale_adaptive;
      low_setting      <= scale_low;
      high_setting     <= scale_high;
    end
  end

  assign window_scale = scale_current;

endmodule
