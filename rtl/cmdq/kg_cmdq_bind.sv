// ============================================================================
// kg_cmdq_bind.sv : checker binding for the command queue
// ============================================================================

bind kg_cmdq kg_cmdq_checker #(
    .NUM_CHANNELS(NUM_CHANNELS)
) cmdq_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .command_req_valid  (command.req_valid),
    .command_req_ready  (command.req_ready),
    .command_req_command(command.req_command),
    .command_rsp_valid  (command.rsp_valid),
    .command_rsp_refused(command.rsp_refused),
    .stage_req_valid    (stage.req_valid),
    .stage_req_ready    (stage.req_ready),
    .stage_req_kind     (stage.req_kind),
    .stage_req_channel  (stage.req_channel),
    .stage_req_epoch    (stage.req_epoch),
    .stage_valid        (stage.stage_valid),
    .stage_ready        (stage.stage_ready),
    .stage_channel      (stage.stage_channel),
    .stage_update       (stage.stage_update),
    .start_valid        (stage.start_valid),
    .start_ready        (stage.start_ready),
    .start_channel      (stage.start_channel),
    .start_sample       (stage.start_sample),
    .start_epoch        (stage.start_epoch),
    .start_done         (stage.start_done),
    .records_valid      (records.valid),
    .records_ready      (records.ready),
    .records_data       (records.data),
    .level              (level),
    .entry_take         (entry_take),
    .free_head          (free_head),
    .entry_release      (entry_release),
    .release_index      (release_index),
    .channel_q          (channel_q),
    .active_q           (active_q),
    .busy_q             (busy_q),
    .nonempty_q         (nonempty_q),
    .flag_write_q       (flag_write_q),
    .start_push         (start_push),
    .start_fifo_ready   (start_fifo_ready),
    .result_ready       (result_ready),
    .emit_valid         (emit_valid),
    .emit_ready         (emit_room)
);
