// ============================================================================
// kg_time_binds.sv : binds the time unit checkers
// ============================================================================

bind kg_time kg_time_checker checker_inst (
    .adc_clk           (adc_clk),
    .adc_rst_n         (adc_rst_n),
    .core_clk          (core_clk),
    .core_rst_n        (core_rst_n),
    .pps_out           (pps_out),
    .pps_qerr          (pps_qerr),
    .pps_qerr_valid    (pps_qerr_valid),
    .command_dst_valid (command_dst_valid),
    .pps_produced      (pps_inst.record_q),
    .event_wr_ready    (event_wr_ready),
    .events_dropped_adc(drops_adc.events),
    .tic_pending       (status.tic_pending),
    .record_restart    (merge_inst.restart),
    .records_valid     (records.valid),
    .records_ready     (records.ready),
    .records_data      (records.data),
    .latches_valid     (latches.valid),
    .latches_ready     (latches.ready),
    .latches_kind      (latches.data[3:0]),
    .busy              (busy),
    .live              (live),
    .slot_count        (slot_count),
    .tic_done          (tic_done),
    .event_tag         (event_tag),
    .pps_edge          (pps_edge)
);

// The slots take the restart a cycle after the unit does, so the checker
// is bound at the unit to see both.
bind kg_time kg_time_slots_checker #(
    .NUM_CHANNELS(NUM_CHANNELS)
) slots_checker_inst (
    .clk            (core_clk),
    .rst_n          (core_rst_n),
    .restart_early  (timebase.restart),
    .restart        (pending_inst.restart),
    .set_valid      (pending_inst.set_valid),
    .set_slot       (pending_inst.set_slot),
    .valid_q        (pending_inst.valid_q),
    .aborting_q     (pending_inst.aborting_q),
    .pending_q      (pending_inst.pending_q),
    .owed_q         (pending_inst.owed_q),
    .outstanding_q  (pending_inst.outstanding_q),
    .oldest_q       (pending_inst.oldest_q),
    .owed_taken     (pending_inst.owed_taken),
    .owed_slot      (pending_inst.owed_slot),
    .latch_taken    (pending_inst.latch_taken),
    .latch_slot     (pending_inst.latch_slot),
    .done_taken     (pending_inst.done_taken),
    .done_slot      (pending_inst.done_slot),
    .skip           (pending_inst.skip),
    .count_q        (pending_inst.count_q),
    .band           (tic.band),
    .resolve_valid  (tic.resolve_valid),
    .resolve_channel(tic.resolve_channel),
    .resolve_next   (tic.resolve_next),
    .active         (tic.active),
    .stop_valid     (tic.stop_valid),
    .stop_channel   (tic.stop_channel)
);

bind kg_time kg_time_request_checker request_checker_inst (
    .clk             (core_clk),
    .rst_n           (core_rst_n),
    .tic_restart     (tic_inst.restart),
    .now             (tic_inst.now),
    .now_waiting_q   (tic_inst.now_waiting_q),
    .now_take        (tic_inst.now_take),
    .now_overflow    (tic_inst.now_overflow),
    .arm_request_q   (tic_inst.arm_request_q),
    .idle            (tic_inst.state_q == tic_inst.ST_IDLE),
    .deciding        (tic_inst.state_q == tic_inst.ST_DECIDE),
    .source_now      (tic_inst.source_q == tic_inst.SOURCE_NOW),
    .set_valid       (tic_inst.set_valid),
    .refuse          (tic_inst.refuse),
    .merge_restart   (merge_inst.restart),
    .restarts        (merge_inst.restarts),
    .first_count     (merge_inst.first_count),
    .timebase_q      (merge_inst.timebase_q),
    .stage_valid_q   (merge_inst.stage_valid_q),
    .stage_timebase_q(merge_inst.stage_timebase_q),
    .stage_q         (merge_inst.stage_q)
);
