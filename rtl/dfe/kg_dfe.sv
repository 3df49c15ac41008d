// ============================================================================
// kg_dfe.sv : digital front end, three sub-band chains
// ============================================================================

module kg_dfe
  import kg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input dfe_cfg_t cfg,
    kg_if_timebase.sink timebase,
    kg_if_raw_sample.sink raw,
    kg_if_band_sample.source l1_out,
    kg_if_band_sample.source g1_out,
    kg_if_band_sample.source l5_out
);

  localparam int LEVEL_W = ADC_W + 1;

  // Offset-binary code c stands for the odd level 2c - 15
  function automatic logic signed [LEVEL_W-1:0] level(input logic [ADC_W-1:0] code);
    level = $signed({~code[ADC_W-1], code[ADC_W-2:0], 1'b1});
  endfunction

  // ==========================================================================
  // Input register
  // ==========================================================================

  // Samples are taken only once a restart has been seen since reset. A sample
  // in the cycle of the restart pulse already belongs to the new timebase.
  logic                      active_q;
  logic                      sample_valid_q;
  logic        [COUNT_W-1:0] sample_count_q;
  logic signed [LEVEL_W-1:0] level_l1_i_q;
  logic signed [LEVEL_W-1:0] level_l1_q_q;
  logic signed [LEVEL_W-1:0] level_l5_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q       <= 1'b0;
      sample_valid_q <= 1'b0;
    end else begin
      if (timebase.restart) begin
        active_q <= 1'b1;
      end
      sample_valid_q <= raw.valid && (active_q || timebase.restart);
    end
  end

  always_ff @(posedge clk) begin
    if (raw.valid) begin
      sample_count_q <= raw.count;
      level_l1_i_q   <= level(raw.l1_i);
      level_l1_q_q   <= level(raw.l1_q);
      level_l5_q     <= level(raw.l5);
    end
  end

  // ==========================================================================
  // Sub-band chains
  // ==========================================================================

  kg_dfe_band #(
      .STAGES(DECIM_SHIFT_L1)
  ) u_band_l1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (timebase.restart),
      .frequency (cfg.nco_frequency[BAND_L1]),
      .in_valid  (sample_valid_q),
      .in_count  (sample_count_q),
      .in_level_i(level_l1_i_q),
      .in_level_q(level_l1_q_q),
      .out_valid (l1_out.valid),
      .out_first (l1_out.first),
      .out_index (l1_out.index),
      .out_i     (l1_out.i),
      .out_q     (l1_out.q)
  );

  kg_dfe_band #(
      .STAGES(DECIM_SHIFT_G1)
  ) u_band_g1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (timebase.restart),
      .frequency (cfg.nco_frequency[BAND_G1]),
      .in_valid  (sample_valid_q),
      .in_count  (sample_count_q),
      .in_level_i(level_l1_i_q),
      .in_level_q(level_l1_q_q),
      .out_valid (g1_out.valid),
      .out_first (g1_out.first),
      .out_index (g1_out.index),
      .out_i     (g1_out.i),
      .out_q     (g1_out.q)
  );

  // The real input enters as I with a zero Q level
  kg_dfe_band #(
      .STAGES(DECIM_SHIFT_L5)
  ) u_band_l5 (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (timebase.restart),
      .frequency (cfg.nco_frequency[BAND_L5]),
      .in_valid  (sample_valid_q),
      .in_count  (sample_count_q),
      .in_level_i(level_l5_q),
      .in_level_q('0),
      .out_valid (l5_out.valid),
      .out_first (l5_out.first),
      .out_index (l5_out.index),
      .out_i     (l5_out.i),
      .out_q     (l5_out.q)
  );

  assign l1_out.blanked = 1'b0;
  assign g1_out.blanked = 1'b0;
  assign l5_out.blanked = 1'b0;

endmodule
