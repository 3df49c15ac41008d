// ============================================================================
// kg_mitig_notch.sv : adaptive notch slot, pass-through for now
// ============================================================================

module kg_mitig_notch
  import kg_pkg::*;
#(
    parameter int FREQUENCY_W = 16,
    parameter int MU_SHIFT_W  = 4
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      restart,
    input  logic                                      enable,
    input  logic                    [ MU_SHIFT_W-1:0] mu_shift,
           kg_if_band_sample.sink                     sample_in,
           kg_if_band_sample.source                   sample_out,
    output logic                    [FREQUENCY_W-1:0] frequency
);

  // ==========================================================================
  // Register stage
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      sample_out.valid <= 1'b0;
    end else begin
      sample_out.valid <= sample_in.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_in.valid && !restart) begin
      sample_out.first   <= sample_in.first;
      sample_out.index   <= sample_in.index;
      sample_out.i       <= sample_in.i;
      sample_out.q       <= sample_in.q;
      sample_out.blanked <= sample_in.blanked;
    end
  end

  // ==========================================================================
  // Centre frequency
  // ==========================================================================

  // The notch filter is not built: the sample passes unchanged whatever the
  // settings, and the frequency reads zero.
  assign frequency = '0;

endmodule
