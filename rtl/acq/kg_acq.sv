// ============================================================================
// kg_acq.sv : acquisition engine
// ============================================================================

module kg_acq
  import kg_pkg::*;
  import kg_acq_accum_pkg::*;
#(
    parameter int FFT_MAX_POINTS = DEFAULT_FFT_POINTS
) (
    input logic clk,
    input logic rst_n,

    // Registers
    input  acq_cfg_t                                 cfg,
    input  logic                                     start,
    input  logic                                     abort_job,
    input  logic        [DOPPLER_BINS_MAX-1:0][31:0] doppler_list,
    output acq_status_t                              status,
    output logic                                     job_done,

    // Sample path
    kg_if_timebase.sink    timebase,
    kg_if_ring_read.reader ring,
    kg_if_ring_status.sink ring_status,
    kg_if_raw_sample.sink  raw,

    // DMA
    input  logic                            snapshot_load_valid,
    output logic                            snapshot_load_ready,
    input  logic               [      12:0] snapshot_load_word,
    input  logic               [BEAT_W-1:0] snapshot_load_data,
    output logic                            load_start,
    output load_cfg_t                       load_cfg,
    input  logic                            load_busy,
    input  logic                            load_error,
           kg_if_record.source              snapshot_records,
           kg_if_record.source              acq_records,

    // Code memory
    kg_if_codemem.client codemem
);

  localparam int CACHE_ADDR_W = $clog2(FFT_MAX_POINTS / 2);

  // Bin results queued in the peak unit. The search stream keeps at most one
  // more bin than this open. The path holds about four one-block bins of
  // 2,048 points, so a ring that keeps up does not hold the stream there.
  localparam int RESULT_DEPTH = 5;

  // ==========================================================================
  // Resets, clears and port sides
  // ==========================================================================

  // The two clear trees stay at this level, so that their flops keep the
  // names by which a random start state is drawn in the tests. kg_acq_glue
  // assigns their groups and checks these counts.
  localparam int FFT_GROUPS = kg_acq_fft_pkg::clear_groups(FFT_MAX_POINTS);
  localparam int PATH_GROUPS = 7 + 2 * FFT_GROUPS;
  localparam int GROUPS = PATH_GROUPS + 3;

  logic                   reset_clear;
  logic [     GROUPS-1:0] reset_q;
  logic                   path_clear_next;
  logic [PATH_GROUPS-1:0] path_clear_q;

  kg_clear_tree #(
      .COPIES(GROUPS)
  ) u_reset_tree (
      .clk    (clk),
      .clear  (reset_clear),
      .clear_q(reset_q)
  );

  kg_clear_tree #(
      .COPIES(PATH_GROUPS)
  ) u_path_clear_tree (
      .clk    (clk),
      .clear  (path_clear_next),
      .clear_q(path_clear_q)
  );

  logic                  control_rst_n;
  logic                  cache_rst_n;
  logic                  doppler_rst_n;
  logic                  replica_rst_n;
  logic                  spectrum_rst_n;
  logic                  build_rst_n;
  logic                  power_rst_n;
  logic                  accum_rst_n;
  logic                  peak_rst_n;
  logic [FFT_GROUPS-1:0] forward_rst_n;
  logic [FFT_GROUPS-1:0] inverse_rst_n;

  logic                  doppler_clear;
  logic                  replica_clear;
  logic                  spectrum_clear;
  logic                  build_clear;
  logic                  power_clear;
  logic                  accum_clear;
  logic                  peak_clear;
  logic [FFT_GROUPS-1:0] forward_clear;
  logic [FFT_GROUPS-1:0] inverse_clear;

  kg_if_ring_read ring_inner ();
  kg_if_codemem codemem_inner ();
  kg_if_record #(.BEATS(SNAPSHOT_BEATS)) snapshot_records_inner ();
  kg_if_record #(.BEATS(RECORD_BEATS)) acq_records_inner ();

  acq_status_t status_inner;
  logic        job_done_inner;
  logic        snapshot_load_ready_inner;
  logic        load_start_inner;

  // ==========================================================================
  // Jobs, capture, snapshot and records
  // ==========================================================================

  kg_if_acq_frame stream ();

  acq_cfg_t               job;
  logic            [31:0] doppler;
  logic                   search_start;
  logic                   build_start;
  logic                   build_cancel;
  logic                   path_clear;
  logic                   path_idle;
  logic                   path_draining;
  logic                   slot_check;
  logic                   slot_check_done;
  logic                   slot_refused;
  logic                   build_done;
  logic                   build_saturated;
  logic                   bin_valid;
  logic                   bin_ready;
  acq_bin_result_t        bin_result;
  logic                   summary_valid;
  logic                   summary_ready;
  acq_bin_result_t        summary;

  kg_acq_control_path #(
      .FFT_MAX_POINTS(FFT_MAX_POINTS),
      .RESULT_DEPTH  (RESULT_DEPTH)
  ) u_control_path (
      .clk                (clk),
      .rst_n              (control_rst_n),
      .port_rst_n         (rst_n),
      .cfg                (cfg),
      .start              (start),
      .abort_job          (abort_job),
      .doppler_list       (doppler_list),
      .status             (status_inner),
      .job_done           (job_done_inner),
      .job                (job),
      .timebase           (timebase),
      .ring               (ring_inner),
      .ring_status        (ring_status),
      .raw                (raw),
      .snapshot_load_valid(snapshot_load_valid),
      .snapshot_load_ready(snapshot_load_ready_inner),
      .snapshot_load_word (snapshot_load_word),
      .snapshot_load_data (snapshot_load_data),
      .load_start         (load_start_inner),
      .load_cfg           (load_cfg),
      .load_busy          (load_busy),
      .load_error         (load_error),
      .snapshot_records   (snapshot_records_inner),
      .acq_records        (acq_records_inner),
      .frames             (stream),
      .doppler            (doppler),
      .search_start       (search_start),
      .build_start        (build_start),
      .build_cancel       (build_cancel),
      .path_clear         (path_clear),
      .path_clear_next    (path_clear_next),
      .path_idle          (path_idle),
      .path_draining      (path_draining),
      .slot_check         (slot_check),
      .slot_check_done    (slot_check_done),
      .slot_refused       (slot_refused),
      .build_done         (build_done),
      .build_saturated    (build_saturated),
      .bin_valid          (bin_valid),
      .bin_ready          (bin_ready),
      .bin_result         (bin_result),
      .summary_valid      (summary_valid),
      .summary_ready      (summary_ready),
      .summary            (summary)
  );

  // ==========================================================================
  // Spectrum cache and slot check
  // ==========================================================================

  logic                    slot_exists;
  logic                    slot_ready;
  logic [   ACQ_EXP_W-1:0] slot_exponent;
  logic [CACHE_ADDR_W-1:0] slot_base;
  logic                    code_fits;
  logic                    cache_build_begin;
  logic                    cache_build_end;
  logic                    search_active;
  logic [   ACQ_EXP_W-1:0] build_exponent;
  logic                    cache_read_enable;
  logic [CACHE_ADDR_W-1:0] cache_read_address;
  logic [            63:0] cache_read_data;
  logic                    cache_write_enable;
  logic [CACHE_ADDR_W-1:0] cache_write_address;
  logic [            63:0] cache_write_data;

  kg_acq_cache #(
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) u_cache (
      .clk           (clk),
      .rst_n         (cache_rst_n),
      .slot          (job.cache_slot),
      .size_log2     (job.size_log2),
      .slot_exists   (slot_exists),
      .slot_ready    (slot_ready),
      .slot_exponent (slot_exponent),
      .slot_base     (slot_base),
      .build_begin   (cache_build_begin),
      .build_end     (cache_build_end),
      .build_exponent(build_exponent),
      .read_enable   (cache_read_enable),
      .read_address  (cache_read_address),
      .read_data     (cache_read_data),
      .write_enable  (cache_write_enable),
      .write_address (cache_write_address),
      .write_data    (cache_write_data)
  );

  // ==========================================================================
  // Doppler mixer and replica
  // ==========================================================================

  kg_if_acq_frame mixed ();
  kg_if_acq_frame replica ();
  kg_if_acq_frame forward_in ();

  kg_acq_doppler u_doppler (
      .clk      (clk),
      .rst_n    (doppler_rst_n),
      .clear    (doppler_clear),
      .frequency(doppler),
      .samples  (stream),
      .mixed    (mixed)
  );

  logic replica_busy;

  kg_acq_replica u_replica (
      .clk      (clk),
      .rst_n    (replica_rst_n),
      .clear    (replica_clear),
      .code     (job.code[6:0]),
      .size_log2(job.size_log2),
      .code_fits(code_fits),
      .start    (build_start),
      .busy     (replica_busy),
      .replica  (replica),
      .codemem  (codemem_inner)
  );

  // ==========================================================================
  // Transforms and spectrum product
  // ==========================================================================

  kg_if_acq_frame spectrum ();
  kg_if_acq_frame product ();
  kg_if_acq_frame correlation ();

  logic forward_idle;
  logic inverse_idle;

  kg_acq_fft_forward #(
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) u_forward (
      .clk  (clk),
      .group_rst_n(forward_rst_n),
      .group_clear(forward_clear),
      .in   (forward_in),
      .out  (spectrum),
      .idle (forward_idle)
  );

  kg_acq_spectrum #(
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) u_spectrum (
      .clk          (clk),
      .rst_n        (spectrum_rst_n),
      .clear        (spectrum_clear),
      .enable       (search_active),
      .slot_base    (slot_base),
      .slot_exponent(slot_exponent),
      .read_enable  (cache_read_enable),
      .read_address (cache_read_address),
      .read_data    (cache_read_data),
      .spectrum     (spectrum),
      .product      (product)
  );

  kg_acq_spectrum_build #(
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) u_spectrum_build (
      .clk          (clk),
      .rst_n        (build_rst_n),
      .clear        (build_clear),
      .start        (build_start),
      .slot_base    (slot_base),
      .spectrum     (spectrum),
      .write_enable (cache_write_enable),
      .write_address(cache_write_address),
      .write_data   (cache_write_data),
      .done         (build_done),
      .exponent     (build_exponent),
      .saturated    (build_saturated)
  );

  kg_acq_fft_inverse #(
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) u_inverse (
      .clk  (clk),
      .group_rst_n(inverse_rst_n),
      .group_clear(inverse_clear),
      .in   (product),
      .out  (correlation),
      .idle (inverse_idle)
  );

  // ==========================================================================
  // Power, accumulation and peaks
  // ==========================================================================

  logic                        power_valid;
  logic                        power_first;
  logic                        power_last;
  logic                        power_train;
  logic        [ACQ_EXP_W-1:0] power_exponent;
  logic                        power_saturated;
  power_pair_t                 power;
  logic                        item_valid;
  acq_item_t                   item;
  logic                        accum_busy;

  kg_acq_power u_power (
      .clk          (clk),
      .rst_n        (power_rst_n),
      .clear        (power_clear),
      .frame        (correlation),
      .out_valid    (power_valid),
      .out_first    (power_first),
      .out_last     (power_last),
      .out_train    (power_train),
      .out_exponent (power_exponent),
      .out_saturated(power_saturated),
      .out_power    (power)
  );

  kg_acq_accum #(
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) u_accum (
      .clk         (clk),
      .rst_n       (accum_rst_n),
      .clear       (accum_clear),
      .start       (search_start),
      .size_log2   (job.size_log2),
      .block_count (job.blocks),
      .bin_count   (job.doppler_bins),
      .in_valid    (power_valid),
      .in_first    (power_first),
      .in_last     (power_last),
      .in_train    (power_train),
      .in_exponent (power_exponent),
      .in_saturated(power_saturated),
      .in_power    (power),
      .item_valid  (item_valid),
      .item        (item),
      .busy        (accum_busy)
  );

  kg_acq_peak #(
      .RESULT_DEPTH(RESULT_DEPTH)
  ) u_peak (
      .clk          (clk),
      .rst_n        (peak_rst_n),
      .clear        (peak_clear),
      .start        (search_start),
      .size_log2    (job.size_log2),
      .window       (job.window),
      .item_valid   (item_valid),
      .item         (item),
      .bin_valid    (bin_valid),
      .bin_ready    (bin_ready),
      .bin_result   (bin_result),
      .summary_valid(summary_valid),
      .summary_ready(summary_ready),
      .summary      (summary)
  );

  // ==========================================================================
  // Resets, port gating and path modes
  // ==========================================================================

  kg_acq_glue #(
      .FFT_MAX_POINTS(FFT_MAX_POINTS),
      .PATH_GROUPS   (PATH_GROUPS),
      .GROUPS        (GROUPS)
  ) u_glue (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .reset_clear              (reset_clear),
      .reset_q                  (reset_q),
      .control_rst_n            (control_rst_n),
      .cache_rst_n              (cache_rst_n),
      .doppler_rst_n            (doppler_rst_n),
      .replica_rst_n            (replica_rst_n),
      .spectrum_rst_n           (spectrum_rst_n),
      .build_rst_n              (build_rst_n),
      .power_rst_n              (power_rst_n),
      .accum_rst_n              (accum_rst_n),
      .peak_rst_n               (peak_rst_n),
      .forward_rst_n            (forward_rst_n),
      .inverse_rst_n            (inverse_rst_n),
      .path_clear_q             (path_clear_q),
      .doppler_clear            (doppler_clear),
      .replica_clear            (replica_clear),
      .spectrum_clear           (spectrum_clear),
      .build_clear              (build_clear),
      .power_clear              (power_clear),
      .accum_clear              (accum_clear),
      .peak_clear               (peak_clear),
      .forward_clear            (forward_clear),
      .inverse_clear            (inverse_clear),
      .ring                     (ring),
      .ring_inner               (ring_inner),
      .codemem                  (codemem),
      .codemem_inner            (codemem_inner),
      .snapshot_records         (snapshot_records),
      .snapshot_records_inner   (snapshot_records_inner),
      .acq_records              (acq_records),
      .acq_records_inner        (acq_records_inner),
      .status                   (status),
      .status_inner             (status_inner),
      .job_done                 (job_done),
      .job_done_inner           (job_done_inner),
      .snapshot_load_ready      (snapshot_load_ready),
      .snapshot_load_ready_inner(snapshot_load_ready_inner),
      .load_start               (load_start),
      .load_start_inner         (load_start_inner),
      .job_kind                 (job.job),
      .slot_check               (slot_check),
      .slot_exists              (slot_exists),
      .slot_ready               (slot_ready),
      .code_fits                (code_fits),
      .slot_check_done          (slot_check_done),
      .slot_refused             (slot_refused),
      .path_clear               (path_clear),
      .path_draining            (path_draining),
      .build_start              (build_start),
      .build_cancel             (build_cancel),
      .build_done               (build_done),
      .search_start             (search_start),
      .summary_valid            (summary_valid),
      .summary_ready            (summary_ready),
      .forward_idle             (forward_idle),
      .inverse_idle             (inverse_idle),
      .replica_busy             (replica_busy),
      .cache_build_begin        (cache_build_begin),
      .cache_build_end          (cache_build_end),
      .search_active            (search_active),
      .path_idle                (path_idle),
      .mixed                    (mixed),
      .replica                  (replica),
      .forward_in               (forward_in)
  );

  logic unused;
  assign unused = ^{accum_busy, job};

endmodule
