// ============================================================================
// kg_sched_binds.sv : checker binding for the scheduler
// ============================================================================

// The dispatch handshakes and the write-back channels are taken from the
// units that unpack the engine interfaces.
bind kg_sched kg_sched_checker #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_ENGINES (NUM_ENGINES)
) sched_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .restart          (restart),
    .pick_pass        (c_pass),
    .pick_ring_valid  (band_valid_any[c_band]),
    .dispatch_valid   (dispatch_inst.out_valid),
    .dispatch_ready   (dispatch_inst.dispatch_ready),
    .dispatch_channel (dispatch_inst.out_channel),
    .writeback_valid  (writeback_valid),
    .writeback_ready  (writeback_ready),
    .writeback_channel(writeback_inst.writeback_channel),
    .request_valid    (request_valid),
    .request_ready    (request_ready),
    .request_kind     (stage.req_kind),
    .request_channel  (request_channel),
    .request_room     (request_queue_ready),
    .report_grant     (report_grant),
    .report_channel   (f_channel),
    .control_grant    (control_request_grant),
    .wb_request_push  (wb_commit && wb_request),
    .answer_valid     (answer_valid),
    .answer_ready     (answer_ready),
    .answer_channel   (answer_channel),
    .ring_valid       (ring_valid),
    .ring_ready       (ring_ready),
    .ring_data        (ring_data),
    .source_ready     (source_ready),
    .stopped          (stopped),
    .stopped_channel  (stopped_channel),
    .stopped_reason   (stopped_reason),
    .request_pending  (outstanding_q),
    .active           (active_q),
    .halting          (flags_inst.halting_q),
    .halt_kind        (halt_kind_q),
    .held             (flags_inst.held_q),
    .applied_ahead    (applied_ahead_q),
    .start_pending    (flags_inst.queued_q | flags_inst.starting_q),
    .stop_at_start    (flags_inst.stop_at_start_q),
    .resume_cut       (resume_cut)
);
