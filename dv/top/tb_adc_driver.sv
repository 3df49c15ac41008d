// ============================================================================
// tb_adc_driver.sv : ADC codes from the model signal synthesis
// ============================================================================

module tb_adc_driver
  import kg_model_dpi::*;
(
    input  logic       clk,
    input  logic [7:0] agc_l1_gain,
    input  logic [7:0] agc_l5_gain,
    output logic [3:0] adc_l1_i,
    output logic [3:0] adc_l1_q,
    output logic [3:0] adc_l5
);

  // ==========================================================================
  // Settings
  // ==========================================================================

  bit enable = 1'b0;
  bit follow_agc = 1'b1;
  int unsigned samples = 0;

  initial begin
    adc_l1_i = 4'd8;
    adc_l1_q = 4'd7;
    adc_l5   = 4'd8;
  end

  // ==========================================================================
  // Drive
  // ==========================================================================

  // The gain words act on the next sample, as an RF gain would.
  always @(posedge clk) begin
    if (enable) begin
      byte unsigned code_i;
      byte unsigned code_q;
      byte unsigned code_l5;

      if (follow_agc) begin
        kgm_sig_gain(KGM_PATH_L1, $isunknown(agc_l1_gain) ? 0 : int'(agc_l1_gain));
        kgm_sig_gain(KGM_PATH_L5, $isunknown(agc_l5_gain) ? 0 : int'(agc_l5_gain));
      end
      kgm_sig_next(code_i, code_q, code_l5);
      adc_l1_i <= code_i[3:0];
      adc_l1_q <= code_q[3:0];
      adc_l5   <= code_l5[3:0];
      samples++;
    end
  end

endmodule
