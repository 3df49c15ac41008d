// ============================================================================
// kg_acq_control_checker.sv : job, snapshot port and record assertions
// ============================================================================

module kg_acq_control_checker
  import kg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic port_rst_n,

    // Job
    input logic        busy,
    input logic        job_done,
    input logic        final_valid,
    input logic        final_done,
    input acq_status_e final_status,

    // Snapshot job slot
    input logic capture_write,
    input logic out_read,
    input logic stream_read,
    input logic job_ready,

    // Records
    input logic                             acq_valid,
    input logic                             acq_ready,
    input logic [          RECORD_BITS-1:0] acq_data,
    input logic                             snapshot_valid,
    input logic                             snapshot_ready,
    input logic [SNAPSHOT_BEATS*BEAT_W-1:0] snapshot_data,

    // Frames and loads
    input logic frame_valid,
    input logic frame_first,
    input logic frame_last,
    input logic load_start,
    input logic load_busy,
    input logic search_start,
    input logic build_start,
    input logic path_clear,
    input logic path_clear_next
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  // The early clear drives registered copies, which must land exactly on
  // the clear itself
  a_clear_next :
  assert property (@(posedge clk) path_clear_next |=> path_clear);

  a_clear_expected :
  assert property (@(posedge clk) disable iff (!rst_n) path_clear |-> $past(path_clear_next));

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !acq_valid && !snapshot_valid && !frame_valid);

  // The sequencer clears a cycle ahead of the rest, and can start a job in
  // the last cycle that the rest spends in reset
  a_idle_in_reset :
  assert property (@(posedge clk) !port_rst_n |=> !busy);

  // ==========================================================================
  // Records
  // ==========================================================================

  a_acq_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   acq_valid && !acq_ready |=> acq_valid && $stable(
      acq_data
  ));

  a_snapshot_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   snapshot_valid && !snapshot_ready |=> snapshot_valid && $stable(
      snapshot_data
  ));

  a_acq_record_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   acq_valid |-> acq_data[3:0] inside {REC_ACQ_BIN, REC_ACQ_SUMMARY, REC_ACQ_JOB});

  // ==========================================================================
  // Job
  // ==========================================================================

  a_done_ends_job :
  assert property (@(posedge clk) disable iff (!rst_n) job_done |=> !busy);

  a_final_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) final_valid |-> busy);

  a_done_is_final :
  assert property (@(posedge clk) disable iff (!rst_n) job_done |-> final_valid && final_done);

  a_final_status_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   final_valid |-> final_status <= ACQ_STATUS_LOAD_ERROR);

  a_one_slot_client :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {capture_write, out_read, stream_read}
  ));

  a_capture_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   capture_write && !job_ready |=> capture_write);

  a_load_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) load_start |-> !load_busy);

  a_path_start_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(search_start && build_start));

  // ==========================================================================
  // Frames
  // ==========================================================================

  a_frame_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) frame_valid && !frame_last |=> frame_valid);

  a_frame_first_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   frame_valid && frame_last |=> !frame_valid || frame_first);

  a_frame_starts_first :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !frame_valid ##1 frame_valid |-> frame_first);

  // ==========================================================================
  // Search abort
  // ==========================================================================

  logic frame_open_q;
  logic search_frames_q;

  always_ff @(posedge clk) begin
    if (!rst_n || path_clear) begin
      frame_open_q <= 1'b0;
    end else if (frame_valid && frame_last) begin
      frame_open_q <= 1'b0;
    end else if (frame_valid && frame_first) begin
      frame_open_q <= 1'b1;
    end
  end

  // Only a stopped search or build clears the path, so a clear after a
  // search has closed a frame is an abort with frames in flight
  always_ff @(posedge clk) begin
    if (!rst_n || search_start || build_start || job_done) begin
      search_frames_q <= 1'b0;
    end else if (frame_valid && frame_last) begin
      search_frames_q <= 1'b1;
    end
  end

  a_clear_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n)
                   path_clear |-> !frame_valid && !frame_open_q);

  c_abort_search :
  cover property (@(posedge clk) disable iff (!rst_n)
                  path_clear && search_frames_q && !frame_open_q);

  c_record_stall :
  cover property (@(posedge clk) disable iff (!rst_n) acq_valid && !acq_ready);

endmodule
