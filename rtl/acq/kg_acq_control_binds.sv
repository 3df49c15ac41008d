// ============================================================================
// kg_acq_control_binds.sv : binds the acquisition control checkers
// ============================================================================

bind kg_acq_control_path kg_acq_control_checker u_control_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .port_rst_n     (port_rst_n),
    .busy           (status.busy),
    .job_done       (job_done),
    .final_valid    (final_valid),
    .final_done     (final_done),
    .final_status   (final_status),
    .capture_write  (capture_write_valid),
    .out_read       (out_read_valid),
    .stream_read    (stream_read_valid),
    .job_ready      (job_ready),
    .acq_valid      (acq_records.valid),
    .acq_ready      (acq_records.ready),
    .acq_data       (acq_records.data),
    .snapshot_valid (snapshot_records.valid),
    .snapshot_ready (snapshot_records.ready),
    .snapshot_data  (snapshot_records.data),
    .frame_valid    (frames.valid),
    .frame_first    (frames.first),
    .frame_last     (frames.last),
    .load_start     (load_start),
    .load_busy      (load_busy),
    .search_start   (search_start),
    .build_start    (build_start),
    .path_clear     (path_clear),
    .path_clear_next(path_clear_next)
);

bind kg_acq_capture kg_acq_capture_checker u_capture_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (start),
    .raw_source   (raw_source_q),
    .ring_response(ring.rsp_valid),
    .lanes_left   (lanes_left_q),
    .word_full    (word_full),
    .write_valid  (write_valid),
    .write_ready  (write_ready),
    .check_fail   (check_fail),
    .done         (done)
);
