// ============================================================================
// kg_dfe_bind.sv : binds the front-end checker
// ============================================================================

bind kg_dfe kg_dfe_checker u_dfe_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .restart     (timebase.restart),
    .raw_valid   (raw.valid),
    .raw_first   (raw.first),
    .band_valid  ({l5_out.valid, g1_out.valid, l1_out.valid}),
    .band_first  ({l5_out.first, g1_out.first, l1_out.first}),
    .band_blanked({l5_out.blanked, g1_out.blanked, l1_out.blanked}),
    .band_index  ({l5_out.index, g1_out.index, l1_out.index})
);
