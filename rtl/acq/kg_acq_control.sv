// ============================================================================
// kg_acq_control.sv : acquisition job sequencing and status
// ============================================================================

module kg_acq_control
  import kg_pkg::*;
#(
    parameter int FFT_MAX_POINTS = DEFAULT_FFT_POINTS
) (
    input logic clk,
    input logic rst_n,

    // Registers
    input  acq_cfg_t    cfg,
    input  logic        start,
    input  logic        abort_job,
    input  logic        restart,
    output acq_cfg_t    job,
    output acq_status_t status,
    output logic        job_done,

    // Capture
    output logic                    capture_start,
    output logic                    capture_stop,
    input  logic                    capture_done,
    input  logic                    capture_overrun,
    input  logic [ACQ_LENGTH_W-1:0] capture_samples,
    input  logic                    capture_first,
    input  logic [     COUNT_W-1:0] capture_first_count,

    // Snapshot to memory
    output logic                    out_start,
    output logic                    out_stop,
    input  logic                    out_done,
    input  logic [ACQ_LENGTH_W-1:0] out_samples,

    // Snapshot from memory
    output logic      load_start,
    output load_cfg_t load_cfg,
    input  logic      load_busy,
    input  logic      load_error,
    input  logic      load_taken,

    // Search path
    output logic search_start,
    output logic build_start,
    output logic build_cancel,
    output logic stream_stop,
    output logic path_draining,
    output logic path_clear,
    output logic path_clear_next,
    input  logic path_idle,
    output logic slot_check,
    input  logic slot_check_done,
    input  logic slot_refused,
    input  logic summary_valid,
    input  logic summary_saturated,
    input  logic build_done,
    input  logic build_saturated,

    // Final record
    output logic                           final_valid,
    output logic                           final_search,
    output logic                           final_values,
    output acq_status_e                    final_status,
    output logic        [ACQ_LENGTH_W-1:0] final_samples,
    input  logic                           final_done
);

  localparam int SNAPSHOT_SAMPLES = 4 * FFT_MAX_POINTS;
  localparam int LOG2_MAX = $clog2(FFT_MAX_POINTS);
  localparam int STEP_MIN = 1 << 16;
  localparam int STEP_LIMIT = 1 << ACQ_DECIM_STEP_W;
  localparam int BEAT_SAMPLES = BEAT_BYTES;
  localparam int BEAT_SHIFT = $clog2(BEAT_SAMPLES);
  localparam int SPAN_W = ACQ_LOG2_MAX + 5;
  localparam int DRAIN_CYCLES = 64;
  localparam int DRAIN_W = $clog2(DRAIN_CYCLES + 1);
  typedef enum logic [3:0] {
    STATE_IDLE,
    STATE_CHECK,
    STATE_SLOT,
    STATE_CAPTURE,
    STATE_SEARCH,
    STATE_BUILD,
    STATE_OUT,
    STATE_LOAD_WAIT,
    STATE_LOAD_RISE,
    STATE_LOAD,
    STATE_DRAIN,
    STATE_FINAL
  } state_e;

  state_e                             state_q;
  acq_cfg_t                           job_q;
  logic                               busy_q;
  logic        [ACQ_JOB_NUMBER_W-1:0] job_number_q;
  acq_status_e                        result_q;
  logic        [                31:0] cycles_q;
  logic        [                31:0] cycles_result_q;
  logic        [         COUNT_W-1:0] first_count_q;
  logic                               stop_q;
  acq_status_e                        stop_status_q;
  acq_status_e                        final_status_q;
  logic                               final_values_q;
  logic        [    ACQ_LENGTH_W-1:0] final_samples_q;
  logic        [    ACQ_LENGTH_W-1:0] loaded_q;
  logic                               load_failed_q;
  logic        [         DRAIN_W-1:0] drain_count_q;

  // ==========================================================================
  // Settings check
  // ==========================================================================

  logic                               bad_q;
  logic        [          SPAN_W-1:0] search_span;
  logic                               length_bad;
  logic                               step_bad;
  logic                               size_bad;

  assign search_span = SPAN_W'(job_q.blocks) << job_q.size_log2;
  assign length_bad = job_q.length == '0 || 32'(job_q.length) > SNAPSHOT_SAMPLES;
  assign step_bad    = job_q.decimation != '0 &&
      (job_q.decimation < STEP_MIN || job_q.decimation >= STEP_LIMIT);
  assign size_bad    = job_q.size_log2 < ACQ_SIZE_W'(ACQ_LOG2_MIN) ||
      job_q.size_log2 > ACQ_SIZE_W'(LOG2_MAX);

  always_ff @(posedge clk) begin
    case (job_q.job)
      ACQ_JOB_CAPTURE:      bad_q <= length_bad || step_bad;
      ACQ_JOB_SEARCH: begin
        bad_q <= size_bad || job_q.blocks == '0 || 32'(search_span) > SNAPSHOT_SAMPLES ||
            job_q.doppler_bins == '0;
      end
      ACQ_JOB_SPECTRUM:     bad_q <= size_bad;
      ACQ_JOB_SNAPSHOT_OUT: bad_q <= length_bad;
      ACQ_JOB_SNAPSHOT_IN:  bad_q <= length_bad;
      default:              bad_q <= 1'b1;
    endcase
  end

  // ==========================================================================
  // Job sequence
  // ==========================================================================

  logic        check_ready_q;
  logic        stop_event;
  logic        stopping;
  acq_status_e stopping_status;
  logic        search_like;

  // Abort and restart are registered before the stop logic, which fans out
  // over the capture and snapshot datapaths. A request counts only if it
  // came while the job could still be stopped, so that START and ABORT
  // written together on an idle engine start the job.
  logic        abort_request_q;
  logic        restart_request_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_request_q   <= 1'b0;
      restart_request_q <= 1'b0;
    end else begin
      abort_request_q   <= abort_job && busy_q && state_q != STATE_FINAL;
      restart_request_q <= restart && busy_q && state_q != STATE_FINAL;
    end
  end

  // A restart outranks an abort in the same cycle or pending from before
  assign search_like = job_q.job == ACQ_JOB_SEARCH || job_q.job == ACQ_JOB_SPECTRUM;
  assign stop_event = busy_q && state_q != STATE_FINAL && (abort_request_q || restart_request_q);
  assign stopping = stop_q || stop_event;
  assign stopping_status =
      (restart_request_q || (stop_q && stop_status_q == ACQ_STATUS_TIMEBASE)) ?
      ACQ_STATUS_TIMEBASE : ACQ_STATUS_ABORTED;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q         <= STATE_IDLE;
      busy_q          <= 1'b0;
      job_number_q    <= '0;
      result_q        <= ACQ_STATUS_DONE;
      cycles_q        <= '0;
      cycles_result_q <= '0;
      first_count_q   <= '0;
      stop_q          <= 1'b0;
      stop_status_q   <= ACQ_STATUS_DONE;
      final_status_q  <= ACQ_STATUS_DONE;
      final_values_q  <= 1'b0;
      check_ready_q   <= 1'b0;
      load_failed_q   <= 1'b0;
    end else begin
      check_ready_q <= state_q == STATE_CHECK;

      if (busy_q && cycles_q != '1) begin
        cycles_q <= cycles_q + 1'b1;
      end

      if (stop_event) begin
        stop_q        <= 1'b1;
        stop_status_q <= stopping_status;
      end

      if (capture_first && state_q == STATE_CAPTURE) begin
        first_count_q <= capture_first_count;
      end
      if (load_error && state_q == STATE_LOAD) begin
        load_failed_q <= 1'b1;
      end

      case (state_q)
        STATE_IDLE: begin
          if (start) begin
            state_q       <= STATE_CHECK;
            busy_q        <= 1'b1;
            job_number_q  <= job_number_q + 1'b1;
            cycles_q      <= 32'd1;
            stop_q        <= 1'b0;
            load_failed_q <= 1'b0;
          end
        end

        // The settings are registered with the start and checked a cycle later
        STATE_CHECK: begin
          if (check_ready_q) begin
            if (bad_q) begin
              state_q        <= STATE_FINAL;
              final_status_q <= ACQ_STATUS_BAD_SETTING;
              final_values_q <= 1'b0;
            end else if (stopping && job_q.job != ACQ_JOB_SPECTRUM) begin
              state_q        <= STATE_FINAL;
              final_status_q <= stopping_status;
              final_values_q <= 1'b0;
            end else if (search_like) begin
              state_q <= STATE_SLOT;
            end else begin
              case (job_q.job)
                ACQ_JOB_CAPTURE:      state_q <= STATE_CAPTURE;
                ACQ_JOB_SNAPSHOT_OUT: state_q <= STATE_OUT;
                default:              state_q <= STATE_LOAD_WAIT;
              endcase
            end
          end
        end

        STATE_SLOT: begin
          if (slot_check_done) begin
            if (slot_refused) begin
              state_q        <= STATE_FINAL;
              final_status_q <= ACQ_STATUS_SLOT_REFUSED;
              final_values_q <= 1'b0;
            end else if (stopping) begin
              state_q        <= STATE_FINAL;
              final_status_q <= stopping_status;
              final_values_q <= 1'b0;
            end else begin
              state_q <= (job_q.job == ACQ_JOB_SEARCH) ? STATE_SEARCH : STATE_BUILD;
            end
          end
        end

        STATE_CAPTURE: begin
          if (capture_done) begin
            state_q        <= STATE_FINAL;
            final_values_q <= 1'b0;
            if (stopping) begin
              final_status_q <= stopping_status;
            end else if (capture_overrun) begin
              final_status_q <= ACQ_STATUS_OVERRUN;
            end else begin
              final_status_q <= ACQ_STATUS_DONE;
            end
          end
        end
        STATE_SEARCH: begin
          if (stopping) begin
            state_q        <= STATE_DRAIN;
            final_status_q <= stopping_status;
            final_values_q <= 1'b0;
          end else if (summary_valid) begin
            state_q        <= STATE_FINAL;
            final_status_q <= summary_saturated ? ACQ_STATUS_SATURATED : ACQ_STATUS_DONE;
            final_values_q <= 1'b1;
          end
        end
        STATE_BUILD: begin
          if (stopping) begin
            state_q        <= STATE_DRAIN;
            final_status_q <= stopping_status;
            final_values_q <= 1'b0;
          end else if (build_done) begin
            state_q        <= STATE_FINAL;
            final_status_q <= build_saturated ? ACQ_STATUS_SATURATED : ACQ_STATUS_DONE;
            final_values_q <= 1'b0;
          end
        end

        STATE_OUT: begin
          if (out_done) begin
            state_q        <= STATE_FINAL;
            final_status_q <= stopping ? stopping_status : ACQ_STATUS_DONE;
            final_values_q <= 1'b0;
          end
        end

        // A load of firmware's own may be running, and the job waits for it
        STATE_LOAD_WAIT: begin
          if (stopping) begin
            state_q        <= STATE_FINAL;
            final_status_q <= stopping_status;
            final_values_q <= 1'b0;
          end else if (!load_busy) begin
            state_q <= STATE_LOAD_RISE;
          end
        end

        // A firmware load started in the last cycle wins, and the job waits again
        STATE_LOAD_RISE: begin
          state_q       <= load_busy ? STATE_LOAD_WAIT : STATE_LOAD;
          first_count_q <= load_busy ? first_count_q : '0;
        end

        STATE_LOAD: begin
          if (stopping) begin
            state_q        <= STATE_FINAL;
            final_status_q <= stopping_status;
            final_values_q <= 1'b0;
          end else if (!load_busy) begin
            state_q <= STATE_FINAL;
            final_status_q <= (load_failed_q || load_error) ? ACQ_STATUS_LOAD_ERROR :
                ACQ_STATUS_DONE;
            final_values_q <= 1'b0;
          end
        end  // Frames in flight run out before the path is cleared, so that no
        // unit of the path sees a frame cut short.
        STATE_DRAIN: begin
          if (drain_count_q == DRAIN_W'(DRAIN_CYCLES)) begin
            state_q <= STATE_FINAL;
          end
        end

        STATE_FINAL: begin
          if (final_done) begin
            state_q         <= STATE_IDLE;
            busy_q          <= 1'b0;
            result_q        <= final_status_q;
            cycles_result_q <= cycles_q;
          end
        end

        default: begin
          state_q <= STATE_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == STATE_IDLE && start) begin
      job_q <= cfg;
    end
  end  // ==========================================================================
  // Path drain
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n || state_q != STATE_DRAIN || !path_idle) begin
      drain_count_q <= '0;
    end else if (drain_count_q != DRAIN_W'(DRAIN_CYCLES)) begin
      drain_count_q <= drain_count_q + 1'b1;
    end
  end

  // ==========================================================================
  // Sample counts
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (state_q == STATE_CHECK) begin
      loaded_q <= '0;
    end else if (load_taken && state_q == STATE_LOAD) begin
      loaded_q <= loaded_q + ACQ_LENGTH_W'(BEAT_SAMPLES);
    end
  end

  always_ff @(posedge clk) begin
    case (state_q)
      STATE_CAPTURE: final_samples_q <= capture_samples;
      STATE_OUT:     final_samples_q <= out_samples;
      STATE_LOAD:    final_samples_q <= loaded_q + (load_taken ? ACQ_LENGTH_W'(BEAT_SAMPLES) : '0);
      STATE_FINAL:   final_samples_q <= final_samples_q;
      default:       final_samples_q <= '0;
    endcase
  end

  // ==========================================================================
  // Unit controls
  // ==========================================================================

  logic go;

  assign go = check_ready_q && state_q == STATE_CHECK && !bad_q && !stopping;

  assign capture_start = go && job_q.job == ACQ_JOB_CAPTURE;
  assign out_start = go && job_q.job == ACQ_JOB_SNAPSHOT_OUT;
  assign capture_stop = state_q == STATE_CAPTURE && stopping;
  assign out_stop = state_q == STATE_OUT && stopping;

  // A stopped build still runs its slot check, so that the slots it overlaps
  // are cleared as a started build would clear them.
  assign slot_check = check_ready_q && state_q == STATE_CHECK && !bad_q && search_like &&
      (!stopping || job_q.job == ACQ_JOB_SPECTRUM);

  logic slot_pass;

  assign slot_pass = state_q == STATE_SLOT && slot_check_done && !slot_refused && !stopping;
  assign search_start = slot_pass && job_q.job == ACQ_JOB_SEARCH;
  assign build_start = slot_pass && job_q.job == ACQ_JOB_SPECTRUM;
  assign build_cancel = state_q == STATE_SLOT && slot_check_done && !slot_refused && stopping &&
      job_q.job == ACQ_JOB_SPECTRUM;
  assign stream_stop = state_q == STATE_SEARCH && stopping;
  assign path_draining = state_q == STATE_DRAIN;
  assign path_clear = state_q == STATE_DRAIN && drain_count_q == DRAIN_W'(DRAIN_CYCLES);

  // The same clear one cycle ahead, for registered copies that reach the
  // search path in the cycle of path_clear
  assign path_clear_next = rst_n && state_q == STATE_DRAIN && path_idle &&
      drain_count_q == DRAIN_W'(DRAIN_CYCLES - 1);

  assign load_start = state_q == STATE_LOAD_RISE && !load_busy;
  assign load_cfg.address = job_q.address;
  assign load_cfg.words = 14'((job_q.length + ACQ_LENGTH_W'(BEAT_SAMPLES - 1)) >> BEAT_SHIFT);
  assign load_cfg.target_word = '0;
  assign load_cfg.to_snapshot = 1'b1;

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign job = job_q;

  assign status.busy = busy_q;
  assign status.job_number = job_number_q;
  assign status.result = result_q;
  assign status.cycles = cycles_result_q;
  assign status.first_count = first_count_q;

  assign job_done = state_q == STATE_FINAL && final_done;
  assign final_valid = state_q == STATE_FINAL;
  assign final_search = job_q.job == ACQ_JOB_SEARCH;
  assign final_values = final_values_q;
  assign final_status = final_status_q;
  assign final_samples = final_samples_q;

endmodule
