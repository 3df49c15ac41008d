// ============================================================================
// kg_loop_bind.sv : checker binding for the loop engine
// ============================================================================

bind kg_loop kg_loop_checker #(
    .NUM_CHANNELS(NUM_CHANNELS)
) loop_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .dumps_valid  (dumps.valid),
    .dumps_ready  (dumps.ready),
    .dumps_data   (dumps.data),
    .dumps_side   (dumps.side),
    .ring_valid   (ring.valid),
    .ring_ready   (ring.ready),
    .ring_data    (ring.data),
    .stage_valid  (stage.valid),
    .stage_ready  (stage.ready),
    .stage_channel(stage.channel),
    .stage_update (stage.update),
    .accept       (accept),
    .lock_q       (lock_q),
    .in_channel   (in_channel),
    .used_q       (used_q),
    .alloc_q      (alloc_q),
    .job_valid_q  (job_valid_q),
    .filter_done  (filter_done),
    .close_start  (filter_done && wb_close),
    .close_locked (lock_q[wb_channel]),
    .close_done   (close_done)
);
