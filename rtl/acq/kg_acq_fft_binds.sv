// ============================================================================
// kg_acq_fft_binds.sv : binds the transform checkers
// ============================================================================

bind kg_acq_fft_forward kg_acq_fft_checker #(
    .FFT_MAX_POINTS(FFT_MAX_POINTS)
) u_checker (
    .clk          (clk),
    .rst_n        (group_rst_n[0]),
    .clear        (group_clear[0]),
    .idle         (idle),
    .in_valid     (in.valid),
    .in_first     (in.first),
    .in_last      (in.last),
    .in_train     (in.train),
    .in_size_log2 (in.size_log2),
    .in_tag       (in.tag),
    .in_exponent  (in.exponent),
    .out_valid    (out.valid),
    .out_first    (out.first),
    .out_last     (out.last),
    .out_train    (out.train),
    .out_size_log2(out.size_log2),
    .out_tag      (out.tag),
    .out_exponent (out.exponent)
);

bind kg_acq_fft_inverse kg_acq_fft_checker #(
    .FFT_MAX_POINTS(FFT_MAX_POINTS)
) u_checker (
    .clk          (clk),
    .rst_n        (group_rst_n[0]),
    .clear        (group_clear[0]),
    .idle         (idle),
    .in_valid     (in.valid),
    .in_first     (in.first),
    .in_last      (in.last),
    .in_train     (in.train),
    .in_size_log2 (in.size_log2),
    .in_tag       (in.tag),
    .in_exponent  (in.exponent),
    .out_valid    (out.valid),
    .out_first    (out.first),
    .out_last     (out.last),
    .out_train    (out.train),
    .out_size_log2(out.size_log2),
    .out_tag      (out.tag),
    .out_exponent (out.exponent)
);
