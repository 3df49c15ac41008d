// ============================================================================
// tb_acq_fft_lint.sv : flat-port harness for linting the transforms
// ============================================================================

// Lint and elaboration tools take no interface port on a top module, so this
// harness chains the two transforms behind flat ports.
module tb_acq_fft_lint
  import kg_pkg::*;
#(
    parameter int FFT_MAX_POINTS = 16384
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            clear,
    input  logic                            in_valid,
    input  logic                            in_first,
    input  logic                            in_last,
    input  logic                            in_train,
    input  logic      [     ACQ_SIZE_W-1:0] in_size_log2,
    input  logic      [ACQ_FRAME_TAG_W-1:0] in_tag,
    input  logic      [      ACQ_EXP_W-1:0] in_exponent,
    input  logic                            in_saturated,
    input  acq_pair_t                       in_sample,
    output logic                            out_valid,
    output logic                            out_first,
    output logic                            out_last,
    output logic                            out_train,
    output logic      [     ACQ_SIZE_W-1:0] out_size_log2,
    output logic      [ACQ_FRAME_TAG_W-1:0] out_tag,
    output logic      [      ACQ_EXP_W-1:0] out_exponent,
    output logic                            out_saturated,
    output acq_pair_t                       out_sample,
    output logic                            forward_idle,
    output logic                            inverse_idle
);

  kg_if_acq_frame samples ();
  kg_if_acq_frame spectrum ();
  kg_if_acq_frame results ();

  assign samples.valid     = in_valid;
  assign samples.first     = in_first;
  assign samples.last      = in_last;
  assign samples.train     = in_train;
  assign samples.size_log2 = in_size_log2;
  assign samples.tag       = in_tag;
  assign samples.exponent  = in_exponent;
  assign samples.saturated = in_saturated;
  assign samples.sample    = in_sample;

  localparam int FFT_GROUPS = kg_acq_fft_pkg::clear_groups(FFT_MAX_POINTS);

  kg_acq_fft_forward #(
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) u_forward (
      .clk        (clk),
      .group_rst_n({FFT_GROUPS{rst_n}}),
      .group_clear({FFT_GROUPS{clear}}),
      .in         (samples),
      .out        (spectrum),
      .idle       (forward_idle)
  );

  kg_acq_fft_inverse #(
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) u_inverse (
      .clk        (clk),
      .group_rst_n({FFT_GROUPS{rst_n}}),
      .group_clear({FFT_GROUPS{clear}}),
      .in         (spectrum),
      .out        (results),
      .idle       (inverse_idle)
  );

  assign out_valid     = results.valid;
  assign out_first     = results.first;
  assign out_last      = results.last;
  assign out_train     = results.train;
  assign out_size_log2 = results.size_log2;
  assign out_tag       = results.tag;
  assign out_exponent  = results.exponent;
  assign out_saturated = results.saturated;
  assign out_sample    = results.sample;

endmodule
