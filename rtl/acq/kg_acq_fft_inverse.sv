// ============================================================================
// kg_acq_fft_inverse.sv : inverse transform, bit-reversed in, natural out
// ============================================================================

module kg_acq_fft_inverse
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
    $error("kg_acq_fft_inverse: FFT_MAX_POINTS must be 4096, 8192 or 16384");
  end

  if (GROUPS != clear_groups(FFT_MAX_POINTS)) begin : gen_group_check
    $error("kg_acq_fft_inverse: GROUPS does not match FFT_MAX_POINTS");
  end

  // Reset and clear copies: the entry, then one per pair, then the cross
  // stage
  localparam int ENTRY_GROUP = 0;
  localparam int CROSS_GROUP = GROUPS - 1;

  // ==========================================================================
  // Entry
  // ==========================================================================

  fft_tag_t  entry_tag;
  acq_pair_t entry_data;
  logic      run_next;

  // Index 0 is the output of the cross stage, and index g + 1 that of pair g
  fft_tag_t  pair_tag   [PAIRS+1];
  acq_pair_t pair_data  [PAIRS+1];

  kg_acq_fft_entry u_entry (
      .clk     (clk),
      .rst_n   (group_rst_n[ENTRY_GROUP]),
      .clear   (group_clear[ENTRY_GROUP]),
      .in      (in),
      .leaving (pair_tag[PAIRS].valid && pair_tag[PAIRS].last),
      .out_tag (entry_tag),
      .out_data(entry_data),
      .idle    (idle),
      .run_next(run_next)
  );

  // ==========================================================================
  // Cross stage
  // ==========================================================================

  fft_tag_t  cross_scaled_tag;
  acq_pair_t cross_scaled_data;
  fft_tag_t  cross_tag;
  acq_pair_t cross_data;

  kg_acq_fft_scale #(
      .ACTIVE_MIN_LOG2(0)
  ) u_cross_scale (
      .clk     (clk),
      .rst_n   (group_rst_n[CROSS_GROUP]),
      .clear   (group_clear[CROSS_GROUP]),
      .in_tag  (entry_tag),
      .in_data (entry_data),
      .out_tag (cross_scaled_tag),
      .out_data(cross_scaled_data)
  );

  kg_acq_fft_cross u_cross (
      .clk     (clk),
      .rst_n   (group_rst_n[CROSS_GROUP]),
      .clear   (group_clear[CROSS_GROUP]),
      .in_tag  (cross_scaled_tag),
      .in_data (cross_scaled_data),
      .out_tag (cross_tag),
      .out_data(cross_data)
  );

  kg_acq_fft_twiddle #(
      .POSITION_W(POSITION_W),
      .PAIR      (0),
      .INVERSE   (1'b1)
  ) u_cross_twiddle (
      .clk     (clk),
      .rst_n   (group_rst_n[CROSS_GROUP]),
      .clear   (group_clear[CROSS_GROUP]),
      .in_tag  (cross_tag),
      .in_data (cross_data),
      .out_tag (pair_tag[0]),
      .out_data(pair_data[0])
  );

  // ==========================================================================
  // Pairs, smallest first
  // ==========================================================================

  for (genvar g = 0; g < PAIRS; g++) begin : gen_pair
    localparam bit HAS_ODD = (2 * g + 1 <= POSITION_W - 1);

    fft_tag_t  scaled_tag;
    acq_pair_t scaled_data;
    fft_tag_t  turned_tag;
    acq_pair_t turned_data;
    fft_tag_t  even_tag;
    acq_pair_t even_data;

    kg_acq_fft_scale #(
        .ACTIVE_MIN_LOG2(2 * g + 2)
    ) u_scale (
        .clk     (clk),
        .rst_n   (group_rst_n[g+1]),
        .clear   (group_clear[g+1]),
        .in_tag  (pair_tag[g]),
        .in_data (pair_data[g]),
        .out_tag (scaled_tag),
        .out_data(scaled_data)
    );

    if (g > 0) begin : gen_twiddle
      kg_acq_fft_twiddle #(
          .POSITION_W(POSITION_W),
          .PAIR      (g),
          .INVERSE   (1'b1)
      ) u_twiddle (
          .clk     (clk),
          .rst_n   (group_rst_n[g+1]),
          .clear   (group_clear[g+1]),
          .in_tag  (scaled_tag),
          .in_data (scaled_data),
          .out_tag (turned_tag),
          .out_data(turned_data)
      );
    end else begin : gen_first
      assign turned_tag  = scaled_tag;
      assign turned_data = scaled_data;
    end

    kg_acq_fft_butterfly #(
        .POSITION_W     (POSITION_W),
        .DELAY_LOG2     (2 * g),
        .ACTIVE_MIN_LOG2(2 * g + 2)
    ) u_butterfly (
        .clk     (clk),
        .rst_n   (group_rst_n[g+1]),
        .clear   (group_clear[g+1]),
        .run_next(run_next),
        .in_tag  (turned_tag),
        .in_data (turned_data),
        .out_tag (even_tag),
        .out_data(even_data)
    );

    if (HAS_ODD) begin : gen_odd
      kg_acq_fft_butterfly #(
          .POSITION_W     (POSITION_W),
          .DELAY_LOG2     (2 * g + 1),
          .ACTIVE_MIN_LOG2(2 * g + 3),
          .ROTATE         (2),
          .ROTATE_BIT     (2 * g + 1)
      ) u_butterfly (
          .clk     (clk),
          .rst_n   (group_rst_n[g+1]),
          .clear   (group_clear[g+1]),
          .run_next(run_next),
          .in_tag  (even_tag),
          .in_data (even_data),
          .out_tag (pair_tag[g+1]),
          .out_data(pair_data[g+1])
      );
    end else begin : gen_lone
      assign pair_tag[g+1]  = even_tag;
      assign pair_data[g+1] = even_data;
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================

  assign out.valid     = pair_tag[PAIRS].valid;
  assign out.first     = pair_tag[PAIRS].first;
  assign out.last      = pair_tag[PAIRS].last;
  assign out.train     = pair_tag[PAIRS].train;
  assign out.size_log2 = pair_tag[PAIRS].size_log2;
  assign out.tag       = pair_tag[PAIRS].tag;
  assign out.exponent  = pair_tag[PAIRS].exponent;
  assign out.saturated = pair_tag[PAIRS].saturated;
  assign out.sample    = pair_data[PAIRS];

endmodule
