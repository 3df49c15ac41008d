// ============================================================================
// kg_corr_binds.sv : checker binding for the correlator engine
// ============================================================================

bind kg_corr kg_corr_checker #(
    .NUM_LANES(NUM_LANES)
) corr_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .restart          (timebase.restart),
    .dispatch_valid   (dispatch.valid),
    .dispatch_ready   (dispatch.ready),
    .dispatch_channel (dispatch.channel),
    .dispatch_epoch   (dispatch.state.epoch),
    .writeback_valid  (writeback.valid),
    .writeback_ready  (writeback.ready),
    .writeback_channel(writeback.channel),
    .writeback_stopped(writeback.stopped),
    .dumps_valid      (dumps.valid),
    .dumps_ready      (dumps.ready),
    .dumps_data       (dumps.data),
    .ring_valid       (ring.req_valid),
    .ring_ready       (ring.req_ready),
    .ring_word        (ring.req_word),
    .ring_reading     (reader.reading_q),
    .codemem_valid    (codemem.req_valid),
    .run_take         (run_take),
    .run_finish       (run_finish),
    .lanes_go         (sequencer.lanes_go),
    .lanes_open_epoch (sequencer.lanes_go && sequencer.at_boundary),
    .run_slot         (run_slot),
    .position         (sequencer.position_q),
    .pass_end         (sequencer.pass_end),
    .word_end         (sequencer.word_end),
    .word_ready       (sequencer.word_ready),
    .job_first        (job_first),
    .job_end          (job_end),
    .issue_valid      (issue_valid),
    .issue            (issue),
    .count            (sequencer.count_q + SAMPLE_COUNT_W'(sequencer.count_pending_q)),
    .slot_empty       ({slot_state_q[1] == 3'd0, slot_state_q[0] == 3'd0}),
    .busy             (busy)
);
