// ============================================================================
// kg_mitig.sv : interference mitigation of the three sub-bands
// ============================================================================

module kg_mitig
  import kg_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  mitig_cfg_t                          cfg,
    output mitig_status_t                       status,
    output logic                    [BANDS-1:0] window_done,
           kg_if_timebase.sink                  timebase,
           kg_if_band_sample.sink               l1_in,
           kg_if_band_sample.sink               g1_in,
           kg_if_band_sample.sink               l5_in,
           kg_if_band_sample.source             l1_out,
           kg_if_band_sample.source             g1_out,
           kg_if_band_sample.source             l5_out
);

  // ==========================================================================
  // One chain per band
  // ==========================================================================

  kg_mitig_band u_l1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .restart    (timebase.restart),
      .band_cfg   (cfg[BAND_L1]),
      .sample_in  (l1_in),
      .sample_out (l1_out),
      .status     (status[BAND_L1]),
      .window_done(window_done[BAND_L1])
  );

  kg_mitig_band u_g1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .restart    (timebase.restart),
      .band_cfg   (cfg[BAND_G1]),
      .sample_in  (g1_in),
      .sample_out (g1_out),
      .status     (status[BAND_G1]),
      .window_done(window_done[BAND_G1])
  );

  kg_mitig_band u_l5 (
      .clk        (clk),
      .rst_n      (rst_n),
      .restart    (timebase.restart),
      .band_cfg   (cfg[BAND_L5]),
      .sample_in  (l5_in),
      .sample_out (l5_out),
      .status     (status[BAND_L5]),
      .window_done(window_done[BAND_L5])
  );

endmodule
