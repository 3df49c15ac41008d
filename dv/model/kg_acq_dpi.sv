// ============================================================================
// kg_acq_dpi.sv : DPI-C imports of the acquisition model
// ============================================================================

package kg_acq_dpi;

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int KGA_RECORD_WORDS = 16;
  localparam int KGA_DOPPLER_LIST = 64;
  localparam int KGA_POINTS_MAX = 16384;

  localparam int KGA_JOB_CAPTURE = 0;
  localparam int KGA_JOB_SEARCH = 1;
  localparam int KGA_JOB_SPECTRUM = 2;
  localparam int KGA_JOB_SNAPSHOT_OUT = 3;
  localparam int KGA_JOB_SNAPSHOT_IN = 4;

  localparam int KGA_STATUS_DONE = 0;
  localparam int KGA_STATUS_TIMEBASE = 1;
  localparam int KGA_STATUS_ABORTED = 2;
  localparam int KGA_STATUS_SATURATED = 3;
  localparam int KGA_STATUS_SLOT_REFUSED = 4;
  localparam int KGA_STATUS_OVERRUN = 5;
  localparam int KGA_STATUS_BAD_SETTING = 6;
  localparam int KGA_STATUS_LOAD_ERROR = 7;

  localparam int KGA_KIND_BIN = 8;
  localparam int KGA_KIND_SUMMARY = 9;
  localparam int KGA_KIND_JOB = 12;

  localparam int unsigned KGA_REG_CTRL = 32'h0700;
  localparam int unsigned KGA_REG_SIZE = 32'h0708;
  localparam int unsigned KGA_REG_MIXER = 32'h070C;
  localparam int unsigned KGA_REG_DECIM = 32'h0710;
  localparam int unsigned KGA_REG_LENGTH = 32'h0714;
  localparam int unsigned KGA_REG_CACHE = 32'h0718;
  localparam int unsigned KGA_REG_WINDOW = 32'h071C;
  localparam int unsigned KGA_REG_DOPPLER_INDEX = 32'h0740;
  localparam int unsigned KGA_REG_DOPPLER_DATA = 32'h0744;
  localparam int unsigned KGA_REG_CODE = 32'h0760;

  // ==========================================================================
  // Set-up and registers
  // ==========================================================================

  import "DPI-C" function void kgm_acq_reset(input int points);

  import "DPI-C" function void kgm_acq_codemem_write(
    input int          word,
    input int unsigned w0,
    input int unsigned w1,
    input int unsigned w2,
    input int unsigned w3
  );

  import "DPI-C" function int kgm_acq_write(
    input int unsigned address,
    input int unsigned value
  );

  import "DPI-C" function int unsigned kgm_acq_read(input int unsigned address);

  // ==========================================================================
  // Inputs
  // ==========================================================================

  import "DPI-C" function void kgm_acq_band_sample(
    input int              band,
    input longint unsigned index,
    input int              i,
    input int              q
  );

  import "DPI-C" function void kgm_acq_raw_sample(
    input longint unsigned count,
    input int              code_i,
    input int              code_q,
    input int              code_l5
  );

  import "DPI-C" function void kgm_acq_load_beat(
    input int          beat,
    input int unsigned w0,
    input int unsigned w1,
    input int unsigned w2,
    input int unsigned w3
  );

  import "DPI-C" function void kgm_acq_snapshot_beat(
    input int          beat,
    input int unsigned w0,
    input int unsigned w1,
    input int unsigned w2,
    input int unsigned w3
  );

  // ==========================================================================
  // Jobs and results
  // ==========================================================================

  import "DPI-C" function int kgm_acq_finish(
    input int              status,
    input longint unsigned first,
    input int unsigned     count
  );

  import "DPI-C" function int kgm_acq_busy();
  import "DPI-C" function int kgm_acq_job();
  import "DPI-C" function int kgm_acq_status();
  import "DPI-C" function int kgm_acq_job_number();
  import "DPI-C" function int unsigned kgm_acq_overrun_count(input int unsigned block);

  import "DPI-C" function int kgm_acq_record_pop(output int unsigned words[KGA_RECORD_WORDS]);

  import "DPI-C" function int kgm_acq_snapshot(input int index);
  import "DPI-C" function longint unsigned kgm_acq_first();

  import "DPI-C" function int kgm_acq_slot(
    input  int slot,
    output int size,
    output int exponent
  );

  import "DPI-C" function void kgm_acq_bin_result(
    input  int          bin,
    output int unsigned peak,
    output int unsigned second,
    output int unsigned floor_value,
    output int          exponent,
    output int          phase,
    output int          saturated
  );

  import "DPI-C" function int kgm_acq_errors();

  // ==========================================================================
  // Transform access
  // ==========================================================================

  import "DPI-C" function void kgm_acq_fft_clear(input int inverse);

  import "DPI-C" function int kgm_acq_fft(
    input  int inverse,
    input  int log2,
    input  int train,
    input  int exponent,
    input  int in_i     [KGA_POINTS_MAX],
    input  int in_q     [KGA_POINTS_MAX],
    output int out_i    [KGA_POINTS_MAX],
    output int out_q    [KGA_POINTS_MAX],
    output int saturated,
    output int shifts   [             8]
  );

  import "DPI-C" function void kgm_acq_fft_bounds(
    input  int  inverse,
    input  real sigma,
    output real bound_rms,
    output real bound_max
  );

endpackage
