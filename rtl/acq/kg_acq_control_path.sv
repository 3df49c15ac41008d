// ============================================================================
// kg_acq_control_path.sv : jobs, capture, snapshot and records
// ============================================================================

module kg_acq_control_path
  import kg_pkg::*;
  import kg_acq_accum_pkg::*;
#(
    parameter int FFT_MAX_POINTS = DEFAULT_FFT_POINTS,
    parameter int RESULT_DEPTH   = 5
) (
    input logic clk,
    input logic rst_n,
    input logic port_rst_n,

    // Registers
    input  acq_cfg_t                                 cfg,
    input  logic                                     start,
    input  logic                                     abort_job,
    input  logic        [DOPPLER_BINS_MAX-1:0][31:0] doppler_list,
    output acq_status_t                              status,
    output logic                                     job_done,
    output acq_cfg_t                                 job,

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

    // Search path
           kg_if_acq_frame.source        frames,
    output logic                  [31:0] doppler,
    output logic                         search_start,
    output logic                         build_start,
    output logic                         build_cancel,
    output logic                         path_clear,
    output logic                         path_clear_next,
    input  logic                         path_idle,
    output logic                         path_draining,
    output logic                         slot_check,
    input  logic                         slot_check_done,
    input  logic                         slot_refused,
    input  logic                         build_done,
    input  logic                         build_saturated,

    input  logic            bin_valid,
    output logic            bin_ready,
    input  acq_bin_result_t bin_result,
    input  logic            summary_valid,
    output logic            summary_ready,
    input  acq_bin_result_t summary
);

  localparam int WORDS = 4 * FFT_MAX_POINTS / LANES_PER_WORD;
  localparam int WORD_ADDR_W = $clog2(WORDS);

  // ==========================================================================
  // Job control
  // ==========================================================================

  logic                           capture_start;
  logic                           capture_stop;
  logic                           capture_done;
  logic                           capture_overrun;
  logic        [ACQ_LENGTH_W-1:0] capture_samples;
  logic                           capture_first;
  logic        [     COUNT_W-1:0] capture_first_count;
  logic                           out_start;
  logic                           out_stop;
  logic                           out_done;
  logic        [ACQ_LENGTH_W-1:0] out_samples;
  logic                           load_taken;
  logic                           final_valid;
  logic                           final_search;
  logic                           final_values;
  acq_status_e                    final_status;
  logic        [ACQ_LENGTH_W-1:0] final_samples;
  logic                           final_done;
  acq_cfg_t                       job_cfg;
  logic                           stream_idle;
  logic                           stream_stop;

  // The sequencer takes the reset as the port sees it, while the units below
  // clear a cycle later from their own copy. A START or ABORT in the first
  // cycle after the release is then taken as in any other cycle. A started
  // job reaches the units two cycles later, once they have cleared.
  kg_acq_control #(
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) u_control (
      .clk                (clk),
      .rst_n              (port_rst_n),
      .cfg                (cfg),
      .start              (start),
      .abort_job          (abort_job),
      .restart            (timebase.restart),
      .job                (job_cfg),
      .status             (status),
      .job_done           (job_done),
      .capture_start      (capture_start),
      .capture_stop       (capture_stop),
      .capture_done       (capture_done),
      .capture_overrun    (capture_overrun),
      .capture_samples    (capture_samples),
      .capture_first      (capture_first),
      .capture_first_count(capture_first_count),
      .out_start          (out_start),
      .out_stop           (out_stop),
      .out_done           (out_done),
      .out_samples        (out_samples),
      .load_start         (load_start),
      .load_cfg           (load_cfg),
      .load_busy          (load_busy),
      .load_error         (load_error),
      .load_taken         (load_taken),
      .search_start       (search_start),
      .build_start        (build_start),
      .build_cancel       (build_cancel),
      .stream_stop        (stream_stop),
      .path_draining      (path_draining),
      .path_clear         (path_clear),
      .path_clear_next    (path_clear_next),
      .path_idle          (path_idle && stream_idle),
      .slot_check         (slot_check),
      .slot_check_done    (slot_check_done),
      .slot_refused       (slot_refused),
      .summary_valid      (summary_valid),
      .summary_saturated  (summary.saturated),
      .build_done         (build_done),
      .build_saturated    (build_saturated),
      .final_valid        (final_valid),
      .final_search       (final_search),
      .final_values       (final_values),
      .final_status       (final_status),
      .final_samples      (final_samples),
      .final_done         (final_done)
  );

  assign job = job_cfg;

  // ==========================================================================
  // Snapshot RAM
  // ==========================================================================

  logic                   job_valid;
  logic                   job_ready;
  logic                   job_write;
  logic [WORD_ADDR_W-1:0] job_word;
  logic [     WORD_W-1:0] job_wdata;
  logic                   job_rsp_valid;
  logic [     WORD_W-1:0] job_rsp_data;

  kg_acq_snapshot #(
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) u_snapshot (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job_write    (job_write),
      .job_word     (job_word),
      .job_wdata    (job_wdata),
      .job_rsp_valid(job_rsp_valid),
      .job_rsp_data (job_rsp_data),
      .load_valid   (snapshot_load_valid),
      .load_ready   (snapshot_load_ready),
      .load_word    (snapshot_load_word),
      .load_data    (snapshot_load_data),
      .load_taken   (load_taken)
  );

  // One job runs at a time, so at most one client asks for the job slot
  logic                   capture_write_valid;
  logic [WORD_ADDR_W-1:0] capture_write_word;
  logic [     WORD_W-1:0] capture_write_data;
  logic                   out_read_valid;
  logic [WORD_ADDR_W-1:0] out_read_word;
  logic                   stream_read_valid;
  logic [WORD_ADDR_W-1:0] stream_read_word;

  assign job_valid = capture_write_valid || out_read_valid || stream_read_valid;
  assign job_write = capture_write_valid;
  assign job_wdata = capture_write_data;

  always_comb begin
    if (capture_write_valid) begin
      job_word = capture_write_word;
    end else if (out_read_valid) begin
      job_word = out_read_word;
    end else begin
      job_word = stream_read_word;
    end
  end

  // ==========================================================================
  // Capture
  // ==========================================================================

  kg_acq_capture #(
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) u_capture (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (capture_start),
      .stop        (capture_stop),
      .source      (job_cfg.source),
      .raw_l5      (job_cfg.raw_l5),
      .mixer       (job_cfg.mixer),
      .decimation  (job_cfg.decimation),
      .length      (job_cfg.length),
      .done        (capture_done),
      .done_overrun(capture_overrun),
      .done_samples(capture_samples),
      .first_taken (capture_first),
      .first_count (capture_first_count),
      .ring        (ring),
      .ring_status (ring_status),
      .raw         (raw),
      .write_valid (capture_write_valid),
      .write_ready (job_ready),
      .write_word  (capture_write_word),
      .write_data  (capture_write_data)
  );

  // ==========================================================================
  // Snapshot to memory
  // ==========================================================================

  kg_acq_snapshot_out #(
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) u_snapshot_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (out_start),
      .stop        (out_stop),
      .length      (job_cfg.length),
      .done        (out_done),
      .done_samples(out_samples),
      .read_valid  (out_read_valid),
      .read_ready  (job_ready),
      .read_word   (out_read_word),
      .rsp_valid   (job_rsp_valid),
      .rsp_data    (job_rsp_data),
      .records     (snapshot_records)
  );

  // ==========================================================================
  // Search stream
  // ==========================================================================

  logic stream_done;
  logic bin_hold;
  logic bin_start;
  logic bin_final;

  // Bins open in the search path
  // A bin finishes during the first pass of the next, so with at most
  // RESULT_DEPTH + 1 bins started and not taken every finished result has a
  // place in the peak unit's queue. The last bin of a search has no next bin
  // and finishes in a pass of its own, so it starts only while at most
  // RESULT_DEPTH - 1 bins are open. The accumulator moves only with input,
  // so the last frame before a wait stays in it. That frame closes the bin
  // before it, never the oldest open bin that the wait is for, so the wait
  // ends as long as a wait leaves three or more bins open.
  localparam int OPEN_W = $clog2(RESULT_DEPTH + 2);
  localparam logic [OPEN_W-1:0] OPEN_BINS_MAX = OPEN_W'(RESULT_DEPTH + 1);
  localparam logic [OPEN_W-1:0] OPEN_FINAL_MAX = OPEN_W'(RESULT_DEPTH);

  if (RESULT_DEPTH < 3) begin : gen_depth_check
    $error("kg_acq_control_path: RESULT_DEPTH must be 3 or more");
  end

  logic [OPEN_W-1:0] bins_open_q;
  logic              bin_taken;

  assign bin_taken = bin_valid && bin_ready;
  assign bin_hold  = bins_open_q >= (bin_final ? OPEN_FINAL_MAX : OPEN_BINS_MAX);

  always_ff @(posedge clk) begin
    if (!rst_n || search_start) begin
      bins_open_q <= '0;
    end else begin
      bins_open_q <= bins_open_q + OPEN_W'(bin_start) - OPEN_W'(bin_taken);
    end
  end

  kg_acq_control_stream #(
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) u_stream (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (search_start),
      .stop        (stream_stop),
      .size_log2   (job_cfg.size_log2),
      .blocks      (job_cfg.blocks),
      .bin_count   (job_cfg.doppler_bins),
      .doppler_list(doppler_list),
      .done        (stream_done),
      .idle        (stream_idle),
      .bin_hold    (bin_hold),
      .bin_start   (bin_start),
      .bin_final   (bin_final),
      .read_valid  (stream_read_valid),
      .read_ready  (job_ready),
      .read_word   (stream_read_word),
      .rsp_valid   (job_rsp_valid),
      .rsp_data    (job_rsp_data),
      .frames      (frames),
      .doppler     (doppler)
  );

  // ==========================================================================
  // Records
  // ==========================================================================

  logic [BAND_W-1:0] ring_band;

  assign ring_band = (job_cfg.job == ACQ_JOB_CAPTURE && job_cfg.source != 2'd3) ?
      job_cfg.source : '0;

  kg_acq_records u_records (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_number   (status.job_number),
      .first_count  (status.first_count),
      .bin_records  (job_cfg.bin_records),
      .discard_bins (path_draining),
      .bin_valid    (bin_valid),
      .bin_ready    (bin_ready),
      .bin_result   (bin_result),
      .summary_valid(summary_valid),
      .summary_ready(summary_ready),
      .summary      (summary),
      .final_valid  (final_valid),
      .final_search (final_search),
      .final_values (final_values),
      .final_status (final_status),
      .final_job    (job_cfg.job),
      .final_band   (ring_band),
      .final_samples(final_samples),
      .final_done   (final_done),
      .records      (acq_records)
  );

  logic unused;
  assign unused = ^{stream_done, timebase.open, timebase.first_count, timebase.count};

endmodule
