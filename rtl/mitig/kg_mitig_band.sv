// ============================================================================
// kg_mitig_band.sv : mitigation chain of one sub-band
// ============================================================================

module kg_mitig_band
  import kg_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    restart,
    input  mitig_band_cfg_t         band_cfg,
           kg_if_band_sample.sink   sample_in,
           kg_if_band_sample.source sample_out,
    output mitig_band_status_t      status,
    output logic                    window_done
);

  localparam int POWER_W = 32;
  localparam int FREQUENCY_W = 16;

  kg_if_band_sample #(.WIDTH(DFE_W)) blanked_sample ();
  kg_if_band_sample #(.WIDTH(DFE_W)) notch_sample ();
  kg_if_band_sample #(.WIDTH(CODE_W)) quantized_sample ();

  logic [POWER_W-1:0]                  window_power_in;
  logic [SCALE_W-1:0]                  window_scale;
  logic                                window_latched;

  logic [NOTCHES-1:0][FREQUENCY_W-1:0] window_frequency;

  // ==========================================================================
  // Pulse blanker
  // ==========================================================================

  kg_mitig_blanker #(
      .POWER_W(POWER_W)
  ) u_blanker (
      .clk            (clk),
      .rst_n          (rst_n),
      .restart        (restart),
      .blank_enable   (band_cfg.blank_enable),
      .blank_threshold(band_cfg.blank_threshold),
      .blank_hold     (band_cfg.blank_hold),
      .sample_in      (sample_in),
      .sample_out     (blanked_sample),
      .window_power_in(window_power_in)
  );

  // ==========================================================================
  // Adaptive notches
  // ==========================================================================

  kg_mitig_notch #(
      .FREQUENCY_W(FREQUENCY_W)
  ) u_notch (
      .clk             (clk),
      .rst_n           (rst_n),
      .restart         (restart),
      .enable          (band_cfg.notch_enable),
      .shift           (band_cfg.notch_mu_shift),
      .sample_in       (blanked_sample),
      .sample_out      (notch_sample),
      .window_frequency(window_frequency)
  );

  // ==========================================================================
  // Requantizer
  // ==========================================================================

  kg_mitig_requant u_requant (
      .clk           (clk),
      .rst_n         (rst_n),
      .restart       (restart),
      .scale_adaptive(band_cfg.scale_adaptive),
      .scale         (band_cfg.scale),
      .scale_low     (band_cfg.scale_low),
      .scale_high    (band_cfg.scale_high),
      .sample_in     (notch_sample),
      .sample_out    (quantized_sample),
      .window_scale  (window_scale)
  );

  // ==========================================================================
  // Window statistics
  // ==========================================================================

  // The input power of a window is settled six cycles after its last sample
  // enters the blanker, and the notch frequencies three cycles after it
  // leaves the notches. Both are before that sample leaves the requantizer.
  kg_mitig_window #(
      .POWER_W    (POWER_W),
      .FREQUENCY_W(FREQUENCY_W)
  ) u_window (
      .clk             (clk),
      .rst_n           (rst_n),
      .restart         (restart),
      .sample_in       (quantized_sample),
      .window_power_in (window_power_in),
      .window_scale    (window_scale),
      .window_frequency(window_frequency),
      .power_in        (status.power_in),
      .power_out       (status.power_out),
      .blank_count     (status.blank_count),
      .scale           (status.scale),
      .window_sequence (status.window_sequence),
      .notch_frequency (status.notch_frequency),
      .window_done     (window_latched)
  );

  // ==========================================================================
  // Output
  // ==========================================================================

  // The sample output is gated in reset and in the restart cycle so that a
  // sample of the old timebase never meets the restart at the consumer.
  logic output_enable;

  assign output_enable      = rst_n && !restart;
  assign window_done        = window_latched && rst_n;
  assign sample_out.valid   = quantized_sample.valid && output_enable;
  assign sample_out.first   = quantized_sample.first;
  assign sample_out.index   = quantized_sample.index;
  assign sample_out.i       = quantized_sample.i;
  assign sample_out.q       = quantized_sample.q;
  assign sample_out.blanked = quantized_sample.blanked;

endmodule
