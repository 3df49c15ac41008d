// ============================================================================
// kg_model_dpi.sv : DPI-C imports of the reference model
// ============================================================================

package kg_model_dpi;

  // ==========================================================================
  // Front end
  // ==========================================================================

  import "DPI-C" function void kgm_fe_restart(
    input longint unsigned c0,
    input int unsigned     nco_l1,
    input int unsigned     nco_g1,
    input int unsigned     nco_l5
  );

  import "DPI-C" function int kgm_fe_push(
    input longint unsigned count,
    input byte unsigned    code_i,
    input byte unsigned    code_q,
    input byte unsigned    code_l5
  );

  import "DPI-C" function void kgm_fe_output(
    input  int              band,
    output longint unsigned index,
    output shortint         i,
    output shortint         q
  );

  import "DPI-C" function int kgm_fe_errors();

  // ==========================================================================
  // Mitigation
  // ==========================================================================

  import "DPI-C" function void kgm_mit_config(
    input int band,
    input int blank_enable,
    input int blank_threshold,
    input int blank_hold,
    input int scale_adaptive,
    input int scale,
    input int scale_low,
    input int scale_high
  );

  import "DPI-C" function void kgm_mit_restart();

  import "DPI-C" function int kgm_mit_push(
    input  int              band,
    input  longint unsigned index,
    input  shortint         i,
    input  shortint         q,
    output byte             i4,
    output byte             q4,
    output byte             blanked
  );

  import "DPI-C" function void kgm_mit_window(
    input  int          band,
    output int unsigned power_in,
    output int unsigned power_out,
    output int          blank_count,
    output int          scale
  );

  import "DPI-C" function int kgm_mit_windows(input int band);
  import "DPI-C" function int kgm_mit_errors();

  // ==========================================================================
  // ADC histograms and AGC
  // ==========================================================================

  import "DPI-C" function void kgm_hist_config(input int log2);
  import "DPI-C" function void kgm_hist_restart(input longint unsigned c0);

  import "DPI-C" function int kgm_hist_push(
    input longint unsigned count,
    input byte unsigned    code_i,
    input byte unsigned    code_q,
    input byte unsigned    code_l5
  );

  import "DPI-C" function int unsigned kgm_hist_bin(
    input int converter,
    input int code
  );

  import "DPI-C" function int kgm_hist_sequence();

  import "DPI-C" function void kgm_agc_config(
    input int path,
    input int loop,
    input int manual,
    input int low,
    input int high,
    input int step
  );

  import "DPI-C" function void kgm_agc_reset();
  import "DPI-C" function void kgm_agc_set(
    input int path,
    input int gain
  );
  import "DPI-C" function int kgm_agc_gain(input int path);

  // ==========================================================================
  // Signal synthesis
  // ==========================================================================

  localparam int KGM_PATH_L1 = 0;
  localparam int KGM_PATH_L5 = 1;

  localparam int KGM_MOD_BPSK = 0;
  localparam int KGM_MOD_BOC11 = 1;
  localparam int KGM_MOD_CBOC = 2;

  localparam int KGM_COMP_DATA = 0;
  localparam int KGM_COMP_PILOT = 1;

  localparam int KGM_JAM_CW = 0;
  localparam int KGM_JAM_PULSED_CW = 1;
  localparam int KGM_JAM_PULSED_NOISE = 2;

  import "DPI-C" function void kgm_sig_init(input longint unsigned seed);
  import "DPI-C" function void kgm_sig_noise(
    input int  path,
    input real sigma
  );
  import "DPI-C" function void kgm_sig_gain(
    input int path,
    input int word
  );
  import "DPI-C" function void kgm_sig_gain_law(input real db_per_step);

  import "DPI-C" function int kgm_sig_add_sat(
    input int  path,
    input real if_hz,
    input real doppler_hz,
    input real rate_hz_s,
    input real rf_hz,
    input real chip_hz,
    input real delay_chips,
    input real cn0_dbhz,
    input int  modulation
  );

  import "DPI-C" function void kgm_sig_sat_memory_code(
    input int sat,
    input int component,
    input int length
  );

  import "DPI-C" function void kgm_sig_sat_lfsr(
    input int          sat,
    input int          component,
    input int          stages,
    input int unsigned feedback1,
    input int unsigned output1,
    input int unsigned init1,
    input int unsigned feedback2,
    input int unsigned output2,
    input int unsigned init2,
    input int          length
  );

  import "DPI-C" function void kgm_sig_sat_lfsr_get(
    input  int          sat,
    input  int          component,
    output int unsigned feedback1,
    output int unsigned output1,
    output int unsigned init1,
    output int unsigned feedback2,
    output int unsigned output2,
    output int unsigned init2
  );

  import "DPI-C" function void kgm_sig_sat_secondary(
    input int              sat,
    input int              component,
    input int              length,
    input longint unsigned bits_low,
    input longint unsigned bits_high
  );

  import "DPI-C" function void kgm_sig_sat_data(
    input int sat,
    input int periods_per_bit
  );

  import "DPI-C" function int kgm_sig_sat_chip(
    input int sat,
    input int component,
    input int k
  );

  import "DPI-C" function int kgm_sig_sat_length(
    input int sat,
    input int component
  );

  import "DPI-C" function int kgm_sig_sat_bit(
    input int     sat,
    input longint k
  );

  import "DPI-C" function real kgm_sig_sat_code_phase(
    input int              sat,
    input longint unsigned n
  );

  import "DPI-C" function real kgm_sig_sat_carrier_phase(
    input int              sat,
    input longint unsigned n
  );

  import "DPI-C" function int kgm_sig_add_jammer(
    input int  path,
    input int  kind,
    input real freq_hz,
    input real amplitude,
    input int  period_samples,
    input int  width_samples,
    input int  offset_samples
  );

  import "DPI-C" function void kgm_sig_next(
    output byte unsigned code_i,
    output byte unsigned code_q,
    output byte unsigned code_l5
  );

  import "DPI-C" function void kgm_sig_skip(input longint unsigned n);
  import "DPI-C" function longint unsigned kgm_sig_time();
  import "DPI-C" function int unsigned kgm_sig_random();

endpackage
