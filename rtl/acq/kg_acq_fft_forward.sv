// ============================================================================
// kg_acq_fft_forward.sv : forward transform, natural in, bit-reversed out
// ============================================================================

module kg_acq_fft_forward
  import kg_pkg::*;
  import kg_acq_fft_pkg::*;
#(
    parameter int FFT_MAX_POINTS = 16384,
    parameter int GROUPS         = clear_groups(FFT_MAX_POINTS)
) (
    input  logic                               clk,
    input  logic                  [GROUPS-1:0] group_rst_n,
    input  logic                  [GROUPS-1:0] group_clear,
           kg_if_acq_frame.sink                in,
           kg_if_acq_frame.source              out,
    output logic                               idle
);

  localparam int LOG2_MAX = $clog2(FFT_MAX_POINTS);
  localparam int POSITION_W = LOG2_MAX - 1;
  localparam int PAIRS = LOG2_MAX / 2;

  if (FFT_MAX_POINTS != (1 << LOG2_MAX) || LOG2_MAX < 12 || LOG2_MAX > ACQ_LOG2_MAX)
  begin : gen_size_check
    $error("kg_acq_fft_forward: FFT_MAX_POINTS must be 4096, 8192 or 16384");
  end

  if (GROUPS != clear_groups(FFT_MAX_POINTS)) begin : gen_group_check
    $error("kg_acq_fft_forward: GROUPS does not match FFT_MAX_POINTS");
  end

  // Reset and clear copies: the entry, then one per pair, then the cross
  // stage
  localparam int ENTRY_GROUP = 0;
  localparam int CROSS_GROUP = GROUPS - 1;

  // ==========================================================================
  // Entry
  // ==========================================================================

  // Index PAIRS is the entry, and index g the output of pair g
  fft_tag_t  pair_tag   [PAIRS+1];
  acq_pair_t pair_data  [PAIRS+1];
  fft_tag_t  final_tag;
  acq_pair_t final_data;
  logic      run_next;

  kg_acq_fft_entry u_entry (
      .clk     (clk),
      .rst_n   (group_rst_n[ENTRY_GROUP]),
      .clear   (group_clear[ENTRY_GROUP]),
      .in      (in),
      .leaving (final_tag.valid && final_tag.last),
      .out_tag (pair_tag[PAIRS]),
      .out_data(pair_data[PAIRS]),
      .idle    (idle),
      .run_next(run_next)
  );

  // ==========================================================================
  // Pairs, largest first
  // ==========================================================================

  for (genvar g = PAIRS - 1; g >= 0; g--) begin : gen_pair
    localparam bit HAS_ODD = (2 * g + 1 <= POSITION_W - 1);

    fft_tag_t  scaled_tag;
    acq_pair_t scaled_data;
    fft_tag_t  odd_tag;
    acq_pair_t odd_data;
    fft_tag_t  even_tag;
    acq_pair_t even_data;

    kg_acq_fft_scale #(
        .ACTIVE_MIN_LOG2(2 * g + 2)
    ) u_scale (
        .clk     (clk),
        .rst_n   (group_rst_n[g+1]),
        .clear   (group_clear[g+1]),
        .in_tag  (pair_tag[g+1]),
        .in_data (pair_data[g+1]),
        .out_tag (scaled_tag),
        .out_data(scaled_data)
    );

    if (HAS_ODD) begin : gen_odd
      kg_acq_fft_butterfly #(
          .POSITION_W     (POSITION_W),
          .DELAY_LOG2     (2 * g + 1),
          .ACTIVE_MIN_LOG2(2 * g + 3)
      ) u_butterfly (
          .clk     (clk),
          .rst_n   (group_rst_n[g+1]),
          .clear   (group_clear[g+1]),
          .run_next(run_next),
          .in_tag  (scaled_tag),
          .in_data (scaled_data),
          .out_tag (odd_tag),
          .out_data(odd_data)
      );
    end else begin : gen_lone
      assign odd_tag  = scaled_tag;
      assign odd_data = scaled_data;
    end

    kg_acq_fft_butterfly #(
        .POSITION_W     (POSITION_W),
        .DELAY_LOG2     (2 * g),
        .ACTIVE_MIN_LOG2(2 * g + 2),
        .ROTATE         (HAS_ODD ? 1 : 0),
        .ROTATE_BIT     (2 * g + 1)
    ) u_butterfly (
        .clk     (clk),
        .rst_n   (group_rst_n[g+1]),
        .clear   (group_clear[g+1]),
        .run_next(run_next),
        .in_tag  (odd_tag),
        .in_data (odd_data),
        .out_tag (even_tag),
        .out_data(even_data)
    );

    if (g > 0) begin : gen_twiddle
      kg_acq_fft_twiddle #(
          .POSITION_W(POSITION_W),
          .PAIR      (g),
          .INVERSE   (1'b0)
      ) u_twiddle (
          .clk     (clk),
          .rst_n   (group_rst_n[g+1]),
          .clear   (group_clear[g+1]),
          .in_tag  (even_tag),
          .in_data (even_data),
          .out_tag (pair_tag[g]),
          .out_data(pair_data[g])
      );
    end else begin : gen_last
      assign pair_tag[g]  = even_tag;
      assign pair_data[g] = even_data;
    end
  end

  // ==========================================================================
  // Cross stage
  // ==========================================================================

  fft_tag_t  cross_scaled_tag;
  acq_pair_t cross_scaled_data;
  fft_tag_t  cross_turned_tag;
  acq_pair_t cross_turned_data;

  kg_acq_fft_scale #(
      .ACTIVE_MIN_LOG2(0)
  ) u_cross_scale (
      .clk     (clk),
      .rst_n   (group_rst_n[CROSS_GROUP]),
      .clear   (group_clear[CROSS_GROUP]),
      .in_tag  (pair_tag[0]),
      .in_data (pair_data[0]),
      .out_tag (cross_scaled_tag),
      .out_data(cross_scaled_data)
  );

  kg_acq_fft_twiddle #(
      .POSITION_W(POSITION_W),
      .PAIR      (0),
      .INVERSE   (1'b0)
  ) u_cross_twiddle (
      .clk     (clk),
      .rst_n   (group_rst_n[CROSS_GROUP]),
      .clear   (group_clear[CROSS_GROUP]),
      .in_tag  (cross_scaled_tag),
      .in_data (cross_scaled_data),
      .out_tag (cross_turned_tag),
      .out_data(cross_turned_data)
  );

  kg_acq_fft_cross u_cross (
      .clk     (clk),
      .rst_n   (group_rst_n[CROSS_GROUP]),
      .clear   (group_clear[CROSS_GROUP]),
      .in_tag  (cross_turned_tag),
      .in_data (cross_turned_data),
      .out_tag (final_tag),
      .out_data(final_data)
  );

  // ==========================================================================
  // Output
  // ==========================================================================

  assign out.valid     = final_tag.valid;
  assign out.first     = final_tag.first;
  assign out.last      = final_tag.last;
  assign out.train     = final_tag.train;
  assign out.size_log2 = final_tag.size_log2;
  assign out.tag       = final_tag.tag;
  assign out.exponent  = final_tag.exponent;
  assign out.saturated = final_tag.saturated;
  assign out.sample    = final_data;

endmodule
