// ============================================================================
// kg_acq_accum_bind.sv : binds the accumulator start checker
// ============================================================================

bind kg_acq_accum kg_acq_accum_start_checker start_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .start    (start),
    .busy     (busy),
    .size_log2(size_log2)
);
