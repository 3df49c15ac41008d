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
  localparam int CHECK_DELAY = 4;
  localparam int CHECK_W = $clog2(CHECK_DELAY + 1);

  // Bin results queued in the peak unit. The search stream keeps at most one
  // more bin than this open. The path holds about four one-block bins of
  // 2,048 points, so a ring that keeps up does not hold the stream there.
  localparam int RESULT_DEPTH = 5;

  // ==========================================================================
  // Reset and clear fan-out
  // ==========================================================================

  // Every group of the engine takes the core reset one cycle late from a
  // copy of its own, so no flop drives the reset of the whole engine. The
  // ports are held quiet from the first cycle of a reset until that copy has
  // cleared the logic behind them, one cycle after the release.
  localparam int FFT_GROUPS = kg_acq_fft_pkg::clear_groups(FFT_MAX_POINTS);
  localparam int GROUP_DOPPLER = 0;
  localparam int GROUP_REPLICA = 1;
  localparam int GROUP_SPECTRUM = 2;
  localparam int GROUP_BUILD = 3;
  localparam int GROUP_POWER = 4;
  localparam int GROUP_ACCUM = 5;
  localparam int GROUP_PEAK = 6;
  localparam int GROUP_FORWARD = 7;
  localparam int GROUP_INVERSE = GROUP_FORWARD + FFT_GROUPS;
  localparam int PATH_GROUPS = GROUP_INVERSE + FFT_GROUPS;
  localparam int GROUP_GATE = PATH_GROUPS;
  localparam int GROUP_CONTROL = PATH_GROUPS + 1;
  localparam int GROUP_CACHE = PATH_GROUPS + 2;
  localparam int GROUPS = PATH_GROUPS + 3;

  logic [GROUPS-1:0] reset_q;
  logic [GROUPS-1:0] group_rst_n;
  logic              quiet;

  kg_clear_tree #(
      .COPIES(GROUPS)
  ) u_reset_tree (
      .clk    (clk),
      .clear  (!rst_n),
      .clear_q(reset_q)
  );

  assign group_rst_n = ~reset_q;
  assign quiet       = !rst_n || reset_q[GROUP_GATE];

  // The search path is cleared from copies of path_clear_next, which lands
  // them in the cycle of path_clear itself.
  logic                   path_clear_next;
  logic [PATH_GROUPS-1:0] path_clear_q;

  kg_clear_tree #(
      .COPIES(PATH_GROUPS)
  ) u_path_clear_tree (
      .clk    (clk),
      .clear  (path_clear_next),
      .clear_q(path_clear_q)
  );

  // ==========================================================================
  // Ports
  // ==========================================================================

  // Transfers are held off while the logic behind a port clears. Responses
  // pass straight through, because the logic that asked for them is in
  // reset and drops them.
  kg_if_ring_read ring_inner ();
  kg_if_codemem codemem_inner ();
  kg_if_record #(.BEATS(SNAPSHOT_BEATS)) snapshot_records_inner ();
  kg_if_record #(.BEATS(RECORD_BEATS)) acq_records_inner ();

  acq_status_t status_inner;
  logic        job_done_inner;
  logic        snapshot_load_ready_inner;
  logic        load_start_inner;

  assign ring.req_valid               = ring_inner.req_valid && !quiet;
  assign ring.req_band                = ring_inner.req_band;
  assign ring.req_word                = ring_inner.req_word;
  assign ring_inner.req_ready         = ring.req_ready && !quiet;
  assign ring_inner.rsp_valid         = ring.rsp_valid;
  assign ring_inner.rsp_data          = ring.rsp_data;

  assign codemem.req_valid            = codemem_inner.req_valid && !quiet;
  assign codemem.req_write            = codemem_inner.req_write;
  assign codemem.req_addr             = codemem_inner.req_addr;
  assign codemem.req_wdata            = codemem_inner.req_wdata;
  assign codemem_inner.req_ready      = codemem.req_ready && !quiet;
  assign codemem_inner.rsp_valid      = codemem.rsp_valid;
  assign codemem_inner.rsp_rdata      = codemem.rsp_rdata;

  assign snapshot_records.valid       = snapshot_records_inner.valid && !quiet;
  assign snapshot_records.data        = snapshot_records_inner.data;
  assign snapshot_records_inner.ready = snapshot_records.ready && !quiet;

  assign acq_records.valid            = acq_records_inner.valid && !quiet;
  assign acq_records.data             = acq_records_inner.data;
  assign acq_records_inner.ready      = acq_records.ready && !quiet;

  // Every status field resets to zero
  assign status                       = quiet ? '0 : status_inner;
  assign job_done                     = job_done_inner && !quiet;
  assign snapshot_load_ready          = snapshot_load_ready_inner && !quiet;
  assign load_start                   = load_start_inner && !quiet;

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
      .rst_n              (group_rst_n[GROUP_CONTROL]),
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
  logic                    build_active_q;
  logic                    search_active_q;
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
      .rst_n         (group_rst_n[GROUP_CACHE]),
      .slot          (job.cache_slot),
      .size_log2     (job.size_log2),
      .slot_exists   (slot_exists),
      .slot_ready    (slot_ready),
      .slot_exponent (slot_exponent),
      .slot_base     (slot_base),
      .build_begin   (build_start || build_cancel),
      .build_end     (build_done && !path_draining),
      .build_exponent(build_exponent),
      .read_enable   (cache_read_enable),
      .read_address  (cache_read_address),
      .read_data     (cache_read_data),
      .write_enable  (cache_write_enable),
      .write_address (cache_write_address),
      .write_data    (cache_write_data)
  );

  // The replica's fit flag follows the job settings three cycles late, so
  // the answer waits a few cycles after the check is asked for.
  logic [CHECK_W-1:0] check_count_q;

  always_ff @(posedge clk) begin
    if (reset_q[GROUP_CACHE]) begin
      check_count_q <= '0;
    end else if (slot_check) begin
      check_count_q <= CHECK_W'(CHECK_DELAY);
    end else if (check_count_q != '0) begin
      check_count_q <= check_count_q - 1'b1;
    end
  end

  assign slot_check_done = check_count_q == CHECK_W'(1);
  assign slot_refused    = !slot_exists ||
      ((job.job == ACQ_JOB_SEARCH) ? !slot_ready : !code_fits);

  // Path modes
  always_ff @(posedge clk) begin
    if (reset_q[GROUP_CACHE] || path_clear) begin
      build_active_q  <= 1'b0;
      search_active_q <= 1'b0;
    end else begin
      if (build_start) begin
        build_active_q <= 1'b1;
      end else if (build_done) begin
        build_active_q <= 1'b0;
      end
      if (search_start) begin
        search_active_q <= 1'b1;
      end else if (summary_valid && summary_ready) begin
        search_active_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Doppler mixer and replica
  // ==========================================================================

  kg_if_acq_frame mixed ();
  kg_if_acq_frame replica ();
  kg_if_acq_frame forward_in ();

  kg_acq_doppler u_doppler (
      .clk      (clk),
      .rst_n    (group_rst_n[GROUP_DOPPLER]),
      .clear    (path_clear_q[GROUP_DOPPLER]),
      .frequency(doppler),
      .samples  (stream),
      .mixed    (mixed)
  );

  logic replica_busy;

  kg_acq_replica u_replica (
      .clk      (clk),
      .rst_n    (group_rst_n[GROUP_REPLICA]),
      .clear    (path_clear_q[GROUP_REPLICA]),
      .code     (job.code[6:0]),
      .size_log2(job.size_log2),
      .code_fits(code_fits),
      .start    (build_start),
      .busy     (replica_busy),
      .replica  (replica),
      .codemem  (codemem_inner)
  );

  // Forward transform input, from the replica during a build
  assign forward_in.valid     = build_active_q ? replica.valid : mixed.valid;
  assign forward_in.first     = build_active_q ? replica.first : mixed.first;
  assign forward_in.last      = build_active_q ? replica.last : mixed.last;
  assign forward_in.train     = build_active_q ? replica.train : mixed.train;
  assign forward_in.size_log2 = build_active_q ? replica.size_log2 : mixed.size_log2;
  assign forward_in.tag       = build_active_q ? replica.tag : mixed.tag;
  assign forward_in.exponent  = build_active_q ? replica.exponent : mixed.exponent;
  assign forward_in.saturated = build_active_q ? replica.saturated : mixed.saturated;
  assign forward_in.sample    = build_active_q ? replica.sample : mixed.sample;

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
      .group_rst_n(group_rst_n[GROUP_FORWARD+:FFT_GROUPS]),
      .group_clear(path_clear_q[GROUP_FORWARD+:FFT_GROUPS]),
      .in   (forward_in),
      .out  (spectrum),
      .idle (forward_idle)
  );

  kg_acq_spectrum #(
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) u_spectrum (
      .clk          (clk),
      .rst_n        (group_rst_n[GROUP_SPECTRUM]),
      .clear        (path_clear_q[GROUP_SPECTRUM]),
      .enable       (search_active_q),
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
      .rst_n        (group_rst_n[GROUP_BUILD]),
      .clear        (path_clear_q[GROUP_BUILD]),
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
      .group_rst_n(group_rst_n[GROUP_INVERSE+:FFT_GROUPS]),
      .group_clear(path_clear_q[GROUP_INVERSE+:FFT_GROUPS]),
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
      .rst_n        (group_rst_n[GROUP_POWER]),
      .clear        (path_clear_q[GROUP_POWER]),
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
      .rst_n       (group_rst_n[GROUP_ACCUM]),
      .clear       (path_clear_q[GROUP_ACCUM]),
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
      .rst_n        (group_rst_n[GROUP_PEAK]),
      .clear        (path_clear_q[GROUP_PEAK]),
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
  // Drain after a stop
  // ==========================================================================

  // A stopped search or build is cleared once both transforms are empty and
  // no replica frame is left. The accumulator and peaks are cleared with
  // whatever they hold, and their results are dropped meanwhile.
  assign path_idle = forward_idle && inverse_idle && !replica_busy && !build_active_q;

  logic unused;
  assign unused = ^{accum_busy, job};

endmodule
