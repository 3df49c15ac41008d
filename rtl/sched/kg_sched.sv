// ============================================================================
// kg_sched.sv : context store and block scheduler
// ============================================================================

module kg_sched
  import kg_pkg::*;
  import kg_sched_pkg::*;
#(
    parameter int NUM_CHANNELS = 128,
    parameter int NUM_ENGINES  = 2
) (
    input logic clk,
    input logic rst_n,

    kg_if_timebase.sink        timebase,
    kg_if_ring_status.sink     ring_status,
    kg_if_window.unit          channel_window,
    kg_if_stage.scheduler      stage,
    kg_if_loop_stage.scheduler loop_stage,

    kg_if_dispatch.scheduler dispatch[NUM_ENGINES],
    kg_if_writeback.scheduler writeback[NUM_ENGINES],
    input logic [NUM_ENGINES-1:0] engine_busy,

    kg_if_record.sink engine_dumps [NUM_ENGINES],
    kg_if_record.sink queue_records,
    kg_if_dump.source dump_ring,

    output logic                         loop_cfg_valid,
    output logic         [CHANNEL_W-1:0] loop_cfg_channel,
    output loop_cfg_t                    loop_cfg,
    output logic         [CHANNEL_W-1:0] loop_status_channel,
    input  loop_status_t                 loop_status,

    output logic [NUM_CHANNELS-1:0][BAND_W-1:0] channel_band,

    output sched_status_t status,
    input  logic          engine_clear,
    output logic          overrun_event,

    kg_if_tic.scheduler tic,
    kg_if_record.source tic_latches
);

  localparam int CH_W = $clog2(NUM_CHANNELS);
  localparam int SOURCES = NUM_ENGINES + 2;
  localparam int SOURCE_STOP = NUM_ENGINES + 1;
  localparam int BAND_SLOTS = 1 << BAND_W;

  if (NUM_CHANNELS < 2 || NUM_CHANNELS > CHANNELS_MAX) begin : gen_channel_check
    $error("kg_sched: NUM_CHANNELS must be 2 to %0d", CHANNELS_MAX);
  end

  if (NUM_ENGINES < 1 || NUM_ENGINES > ENGINES_MAX) begin : gen_engine_check
    $error("kg_sched: NUM_ENGINES must be 1 to %0d", ENGINES_MAX);
  end

  // ==========================================================================
  // Port unpacking
  // ==========================================================================

  logic                   restart;
  logic [NUM_ENGINES-1:0] writeback_valid;
  logic [NUM_ENGINES-1:0] writeback_ready;
  logic [NUM_ENGINES-1:0] writeback_latched;
  logic [    SOURCES-1:0] source_ready;
  logic                   stop_valid;
  logic [   RECORD_W-1:0] stop_data;

  assign restart = timebase.restart;

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_engine_ports
    assign writeback_valid[engine]   = writeback[engine].valid;
    assign writeback_ready[engine]   = writeback[engine].ready;
    assign writeback_latched[engine] = writeback[engine].tic_latched;
  end

  logic                       request_valid;
  logic                       request_ready;
  logic       [CHANNEL_W-1:0] request_channel;
  logic                       answer_valid;
  logic                       answer_ready;
  logic       [CHANNEL_W-1:0] answer_channel;
  logic                       ring_valid;
  logic                       ring_ready;
  logic       [ RECORD_W-1:0] ring_data;
  dump_side_t                 ring_side;

  logic       [     CH_W-1:0] stage_index;

  assign request_ready   = stage.req_ready;
  assign stage_index     = CH_W'(answer_channel);
  assign answer_valid    = stage.stage_valid;
  assign answer_channel  = stage.stage_channel;
  assign ring_ready      = dump_ring.ready;
  assign dump_ring.valid = ring_valid;
  assign dump_ring.data  = ring_data;
  assign dump_ring.side  = ring_side;

  // ==========================================================================
  // Channel flags
  // ==========================================================================

  logic           [ NUM_CHANNELS-1:0]             active_q;
  halt_e          [ NUM_CHANNELS-1:0]             halt_kind_q;
  logic           [ NUM_CHANNELS-1:0]             outstanding_q;
  logic           [ NUM_CHANNELS-1:0]             slew_command_q;
  logic           [ NUM_CHANNELS-1:0]             slew_loop_q;
  logic           [ NUM_CHANNELS-1:0]             loop_written_q;
  logic           [ NUM_CHANNELS-1:0]             applied_ahead_q;
  logic           [ NUM_CHANNELS-1:0][BAND_W-1:0] band_q;
  loop_mode_e     [ NUM_CHANNELS-1:0]             mode_q;
  logic           [ NUM_CHANNELS-1:0][       7:0] overrun_stops_q;
  logic           [ NUM_CHANNELS-1:0][       2:0] last_reason_q;
  logic           [ NUM_CHANNELS-1:0]             ready;
  logic           [ NUM_CHANNELS-1:0]             behind;
  logic           [ NUM_CHANNELS-1:0]             window_active;
  logic           [ NUM_CHANNELS-1:0]             ahead;
  logic           [ NUM_CHANNELS-1:0]             start_blocked;
  logic           [ NUM_CHANNELS-1:0]             stop_eligible;

  // ==========================================================================
  // Context store, start sequencer and channel window
  // ==========================================================================

  logic                                           side_request;
  logic                                           c_valid_q;
  logic           [    CHANNEL_W-1:0]             c_channel;
  logic                                           pick_valid;
  logic           [         CH_W-1:0]             pick_channel;
  logic           [ NUM_CHANNELS-1:0]             pick_set;

  cfg_words_t                                     cfg_rdata;
  chan_state_t                                    state_rdata;
  chan_update_t                                   command_rdata;
  chan_update_t                                   loop_rdata;
  slew_position_t                                 slew_command_rdata;
  slew_position_t                                 slew_loop_rdata;

  logic                                           cfg_write_valid;
  logic           [    CHANNEL_W-1:0]             cfg_write_channel;
  cfg_words_t                                     cfg_write_data;
  logic                                           state_write_enable;
  logic           [         CH_W-1:0]             state_write_address;
  chan_state_t                                    state_write_data;
  logic           [         CH_W-1:0]             loop_index;

  logic                                           control_state_write;
  logic           [    CHANNEL_W-1:0]             control_state_channel;
  chan_state_t                                    control_state_data;
  logic                                           control_request_valid;
  logic                                           control_request_grant;
  stage_request_e                                 control_request_kind;
  logic           [    CHANNEL_W-1:0]             control_request_channel;
  logic           [      EPOCH_W-1:0]             control_request_epoch;

  logic                                           started;
  logic           [    CHANNEL_W-1:0]             started_channel;
  logic           [       BAND_W-1:0]             started_band;
  logic           [BLOCK_INDEX_W-1:0]             started_block;
  loop_mode_e                                     started_mode;
  logic                                           stopped;
  logic           [    CHANNEL_W-1:0]             stopped_channel;
  logic           [              7:0]             stopped_reason;
  logic                                           slewed;
  logic                                           slewed_loop;
  logic           [    CHANNEL_W-1:0]             slewed_channel;
  logic                                           start_handshake;

  assign loop_index      = CH_W'(loop_stage.channel);
  assign start_handshake = stage.start_valid && stage.start_ready;

  // Resume points of blocks cut by a restart
  logic [NUM_CHANNELS-1:0]                resume_cut;
  logic [NUM_CHANNELS-1:0][BLOCK_SHIFT:0] resume_offset;

  kg_sched_contexts #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) contexts_inst (
      .clk                  (clk),
      .rst_n                (rst_n),
      .restart              (restart),
      .pick_valid           (pick_valid),
      .pick_channel         (pick_channel),
      .side_request         (side_request),
      .cfg_rdata            (cfg_rdata),
      .state_rdata          (state_rdata),
      .command_rdata        (command_rdata),
      .loop_rdata           (loop_rdata),
      .slew_command_rdata   (slew_command_rdata),
      .slew_loop_rdata      (slew_loop_rdata),
      .state_write_enable   (state_write_enable),
      .state_write_address  (state_write_address),
      .state_write_data     (state_write_data),
      .answer_valid         (answer_valid),
      .answer_index         (stage_index),
      .answer_update        (stage.stage_update),
      .loop_valid           (loop_stage.valid),
      .loop_index           (loop_index),
      .loop_update          (loop_stage.update),
      .channel_band         (channel_band),
      .start_valid          (stage.start_valid),
      .start_ready          (stage.start_ready),
      .start_channel        (stage.start_channel),
      .start_sample         (stage.start_sample),
      .start_epoch          (stage.start_epoch),
      .start_done           (stage.start_done),
      .start_ok             (stage.start_ok),
      .start_blocked        (start_blocked),
      .stop_eligible        (stop_eligible),
      .stop_kind            (halt_kind_q),
      .resume_cut           (resume_cut),
      .resume_offset        (resume_offset),
      .slew_command_pending (slew_command_q),
      .slew_loop_pending    (slew_loop_q),
      .request_outstanding  (outstanding_q),
      .control_state_write  (control_state_write),
      .control_state_channel(control_state_channel),
      .control_state_data   (control_state_data),
      .request_valid        (control_request_valid),
      .request_grant        (control_request_grant),
      .request_kind         (control_request_kind),
      .request_channel      (control_request_channel),
      .request_epoch        (control_request_epoch),
      .record_valid         (stop_valid),
      .record_ready         (source_ready[SOURCE_STOP]),
      .record_data          (stop_data),
      .started              (started),
      .started_channel      (started_channel),
      .started_band         (started_band),
      .started_block        (started_block),
      .started_mode         (started_mode),
      .stopped              (stopped),
      .stopped_channel      (stopped_channel),
      .stopped_reason       (stopped_reason),
      .slewed               (slewed),
      .slewed_loop          (slewed_loop),
      .slewed_channel       (slewed_channel),
      .channel_window       (channel_window),
      .status_channel       (loop_status_channel),
      .cfg_write_valid      (cfg_write_valid),
      .cfg_write_channel    (cfg_write_channel),
      .cfg_write_data       (cfg_write_data),
      .window_active        (window_active),
      .channel_active       (active_q),
      .last_reason          (last_reason_q),
      .overrun_stops        (overrun_stops_q),
      .loop_status          (loop_status)
  );

  assign answer_ready      = rst_n;
  assign stage.stage_ready = answer_ready;
  assign loop_stage.ready  = rst_n;

  // ==========================================================================
  // Pick (stages A and B) and dispatch pipeline (stages C to F)
  // ==========================================================================

  logic            any_engine_free;

  logic            c_pass;
  logic [CH_W-1:0] c_index;

  assign c_index = CH_W'(c_channel);

  // Ring and TIC views by band code
  logic [BAND_SLOTS-1:0]                    complete_any;
  logic [BAND_SLOTS-1:0]                    band_valid_any;
  logic [BAND_SLOTS-1:0]                    band_first_any;
  logic [BAND_SLOTS-1:0][BLOCK_INDEX_W-1:0] newest_any;
  logic [BAND_SLOTS-1:0][BLOCK_INDEX_W-1:0] first_any;
  logic [    BAND_W-1:0]                    c_band;

  kg_sched_front #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) front_inst (
      .clk            (clk),
      .rst_n          (rst_n),
      .restart        (restart),
      .ring_status    (ring_status),
      .ready          (ready),
      .behind         (behind),
      .band           (band_q),
      .any_engine_free(any_engine_free),
      .side_request   (side_request),
      .pick_valid     (pick_valid),
      .pick_channel   (pick_channel),
      .pick_set       (pick_set),
      .c_band         (c_band),
      .complete_any   (complete_any),
      .band_valid_any (band_valid_any),
      .band_first_any (band_first_any),
      .newest_any     (newest_any),
      .first_any      (first_any)
  );

  // Stages D to F
  logic                                       f_dispatch;
  logic                                       f_cancel;
  logic                                       f_overrun;
  logic                                       f_report;
  logic       [   CHANNEL_W-1:0]              f_channel;
  logic       [       LAG_W-1:0]              f_lag;
  logic       [     EPOCH_W-1:0]              f_epoch;
  logic       [        CH_W-1:0]              f_index;
  logic       [ NUM_ENGINES-1:0][EPOCH_W-1:0] engine_epoch;
  logic       [ NUM_ENGINES-1:0][EPOCH_W-1:0] engine_next_epoch;
  logic       [ NUM_ENGINES-1:0]              engine_mode_valid;
  loop_mode_e [ NUM_ENGINES-1:0]              engine_mode;
  logic       [ NUM_ENGINES-1:0][        1:0] engine_rate_command;
  logic       [NUM_CHANNELS-1:0][        1:0] rate_command_q;
  logic       [   TIC_SLOTS-1:0]              c_tic_pending;

  assign f_index = CH_W'(f_channel);

  kg_sched_dispatch #(
      .NUM_ENGINES(NUM_ENGINES)
  ) dispatch_inst (
      .clk                (clk),
      .rst_n              (rst_n),
      .restart            (restart),
      .c_valid            (c_valid_q),
      .c_channel          (c_channel),
      .c_pass             (c_pass),
      .pick_valid         (pick_valid),
      .pick_channel       (CHANNEL_W'(pick_channel)),
      .any_engine_free    (any_engine_free),
      .c_mode             (mode_q[c_index]),
      .c_loop_written     (loop_written_q[c_index]),
      .c_rate_command     (rate_command_q[c_index]),
      .c_band             (c_band),
      .c_newest           (newest_any[c_band]),
      .c_first            (first_any[c_band]),
      .c_ring_valid       (band_valid_any[c_band]),
      .c_applied_ahead    (applied_ahead_q[c_index]),
      .cfg_rdata          (cfg_rdata),
      .state_rdata        (state_rdata),
      .command_rdata      (command_rdata),
      .loop_rdata         (loop_rdata),
      .slew_command_rdata (slew_command_rdata),
      .slew_loop_rdata    (slew_loop_rdata),
      .complete_any       (complete_any),
      .tic_count          (tic.slot_count),
      .c_tic_pending      (c_tic_pending),
      .f_dispatch         (f_dispatch),
      .f_cancel           (f_cancel),
      .f_overrun          (f_overrun),
      .f_report           (f_report),
      .f_channel          (f_channel),
      .f_lag              (f_lag),
      .f_epoch            (f_epoch),
      .dispatch           (dispatch),
      .writeback_taken    (writeback_valid & writeback_ready),
      .engine_epoch       (engine_epoch),
      .engine_next_epoch  (engine_next_epoch),
      .engine_mode_valid  (engine_mode_valid),
      .engine_mode        (engine_mode),
      .engine_rate_command(engine_rate_command)
  );

  // ==========================================================================
  // Write-back commit
  // ==========================================================================

  logic                           request_queue_ready;
  logic                           report_grant;

  logic                           wb_taken;
  logic           [CHANNEL_W-1:0] wb_channel;
  logic           [     CH_W-1:0] wb_index;
  chan_state_t                    wb_state;
  logic                           wb_boundary;
  logic                           wb_stopped;
  logic                           wb_overrun;
  logic                           wb_reread;
  loop_mode_e                     wb_mode_after;
  logic                           wb_epoch_began;
  logic           [          1:0] wb_rate_command;
  logic                           wb_applied_ahead;
  logic                           wb_request;
  stage_request_e                 wb_request_kind;
  logic           [  EPOCH_W-1:0] wb_request_epoch;

  kg_sched_writeback #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ENGINES (NUM_ENGINES)
  ) writeback_inst (
      .clk                (clk),
      .rst_n              (rst_n),
      .take_enable        (request_queue_ready && !control_state_write && !control_request_valid &&
                           !f_report),
      .writeback          (writeback),
      .engine_epoch       (engine_epoch),
      .engine_next_epoch  (engine_next_epoch),
      .engine_mode_valid  (engine_mode_valid),
      .engine_mode        (engine_mode),
      .channel_mode       (mode_q),
      .engine_rate_command(engine_rate_command),
      .taken              (wb_taken),
      .channel            (wb_channel),
      .state              (wb_state),
      .boundary           (wb_boundary),
      .stopped            (wb_stopped),
      .overrun            (wb_overrun),
      .reread             (wb_reread),
      .mode_after         (wb_mode_after),
      .epoch_began        (wb_epoch_began),
      .rate_command       (wb_rate_command),
      .applied_ahead      (wb_applied_ahead),
      .request            (wb_request),
      .request_kind       (wb_request_kind),
      .request_epoch      (wb_request_epoch)
  );

  assign wb_index = CH_W'(wb_channel);

  // A write-back in the restart cycle is taken and dropped, because the
  // restart stops every channel.
  logic wb_commit;

  assign wb_commit = wb_taken && !restart;

  // Rate commands applied where each channel's newest epoch began. The merge
  // at the next boundary drops the loop rates of those types.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rate_command_q <= '0;
    end else if (wb_commit && wb_epoch_began) begin
      rate_command_q[wb_index] <= wb_rate_command;
    end
  end

  assign state_write_enable  = control_state_write || wb_commit;
  assign state_write_address = control_state_write ? CH_W'(control_state_channel) : wb_index;
  assign state_write_data    = control_state_write ? control_state_data : wb_state;

  // ==========================================================================
  // Stage requests
  // ==========================================================================

  logic                 request_push;
  logic [CHANNEL_W-1:0] request_push_channel;

  // A report in the restart cycle is dropped with the channel's run
  kg_sched_requests requests_inst (
      .clk            (clk),
      .rst_n          (rst_n),
      .report_valid   (f_report),
      .report_drop    (restart),
      .report_grant   (report_grant),
      .report_channel (f_channel),
      .report_epoch   (f_epoch),
      .control_valid  (control_request_valid),
      .control_grant  (control_request_grant),
      .control_kind   (control_request_kind),
      .control_channel(control_request_channel),
      .control_epoch  (control_request_epoch),
      .wb_push        (wb_commit && wb_request),
      .wb_kind        (wb_request_kind),
      .wb_channel     (wb_channel),
      .wb_epoch       (wb_request_epoch),
      .queue_ready    (request_queue_ready),
      .push           (request_push),
      .push_channel   (request_push_channel),
      .request_valid  (request_valid),
      .request_ready  (request_ready),
      .request_kind   (stage.req_kind),
      .request_channel(request_channel),
      .request_epoch  (stage.req_epoch)
  );

  assign stage.req_valid   = request_valid;
  assign stage.req_channel = request_channel;

  // ==========================================================================
  // Channel flag updates
  // ==========================================================================

  logic stop_counts;

  assign stop_counts               = stopped && (stopped_reason != REASON_CONFIG);

  // The command queue takes the channel as idle from here on
  assign stage.stop_queued         = rst_n && stop_counts;
  assign stage.stop_queued_channel = stopped_channel;

  logic            loop_owed;
  logic [CH_W-1:0] loop_owed_index;

  kg_sched_flags #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) flags_inst (
      .clk                 (clk),
      .rst_n               (rst_n),
      .restart             (restart),
      .complete_any        (complete_any),
      .band_first_any      (band_first_any),
      .band_valid_any      (band_valid_any),
      .newest_any          (newest_any),
      .pick_set            (pick_set),
      .c_valid             (c_valid_q),
      .c_index             (c_index),
      .c_pass              (c_pass),
      .f_dispatch          (f_dispatch),
      .f_cancel            (f_cancel),
      .f_overrun           (f_overrun),
      .f_report            (f_report),
      .report_sent         (report_grant),
      .f_index             (f_index),
      .f_lag               (f_lag),
      .wb_commit           (wb_commit),
      .wb_index            (wb_index),
      .wb_overrun          (wb_overrun),
      .wb_stopped          (wb_stopped),
      .wb_reread           (wb_reread),
      .wb_applied_ahead    (wb_applied_ahead),
      .wb_mode_after       (wb_mode_after),
      .request_push        (request_push),
      .request_index       (CH_W'(request_push_channel)),
      .answer_valid        (answer_valid),
      .answer_index        (stage_index),
      .answer_slew         (stage.stage_update.valid && stage.stage_update.slew_valid),
      .loop_valid          (loop_stage.valid),
      .loop_index          (loop_index),
      .loop_slew           (loop_stage.update.valid && loop_stage.update.slew_valid),
      .loop_owed           (loop_owed),
      .loop_owed_index     (loop_owed_index),
      .slewed              (slewed),
      .slewed_loop         (slewed_loop),
      .slewed_index        (CH_W'(slewed_channel)),
      .start_handshake     (start_handshake),
      .start_queued        (stage.start_queued),
      .start_queued_channel(stage.start_queued_channel),
      .start_index         (CH_W'(stage.start_channel)),
      .start_done          (stage.start_done),
      .started             (started),
      .started_index       (CH_W'(started_channel)),
      .started_band        (started_band),
      .started_block       (started_block),
      .started_mode        (started_mode),
      .stopped             (stopped),
      .stopped_index       (CH_W'(stopped_channel)),
      .stopped_reason      (stopped_reason),
      .stop_counts         (stop_counts),
      .active_q            (active_q),
      .halt_kind_q         (halt_kind_q),
      .outstanding_q       (outstanding_q),
      .slew_command_q      (slew_command_q),
      .slew_loop_q         (slew_loop_q),
      .loop_written_q      (loop_written_q),
      .applied_ahead_q     (applied_ahead_q),
      .band_q              (band_q),
      .mode_q              (mode_q),
      .overrun_stops_q     (overrun_stops_q),
      .last_reason_q       (last_reason_q),
      .ready               (ready),
      .behind              (behind),
      .ahead               (ahead),
      .window_active       (window_active),
      .start_blocked       (start_blocked),
      .stop_eligible       (stop_eligible)
  );

  // ==========================================================================
  // Records, TIC latches and loop configuration
  // ==========================================================================

  kg_sched_record_path #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ENGINES (NUM_ENGINES)
  ) record_path_inst (
      .clk              (clk),
      .rst_n            (rst_n),
      .engine_dumps     (engine_dumps),
      .queue_records    (queue_records),
      .stop_valid       (stop_valid),
      .stop_data        (stop_data),
      .source_ready     (source_ready),
      .ring_valid       (ring_valid),
      .ring_ready       (ring_ready),
      .ring_data        (ring_data),
      .ring_side        (ring_side),
      .tic              (tic),
      .tic_latches      (tic_latches),
      .active           (window_active),
      .ahead            (ahead),
      .band             (band_q),
      .wb_commit        (wb_commit),
      .wb_channel       (wb_channel),
      .wb_latched       ((writeback_ready & writeback_latched) != '0),
      .wb_overrun       (wb_overrun),
      .wb_next          (wb_state.next_sample),
      .stopped          (stopped),
      .stopped_index    (CH_W'(stopped_channel)),
      .resume_cut       (resume_cut),
      .resume_offset    (resume_offset),
      .c_index          (c_index),
      .c_pending        (c_tic_pending),
      .channel_mode     (mode_q),
      .loop_owed        (loop_owed),
      .loop_owed_index  (loop_owed_index),
      .cfg_write_valid  (cfg_write_valid),
      .cfg_write_channel(cfg_write_channel),
      .cfg_write_data   (cfg_write_data),
      .loop_cfg_valid   (loop_cfg_valid),
      .loop_cfg_channel (loop_cfg_channel),
      .loop_cfg         (loop_cfg)
  );

  // ==========================================================================
  // Status
  // ==========================================================================

  kg_sched_status #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ENGINES (NUM_ENGINES)
  ) status_inst (
      .clk           (clk),
      .rst_n         (rst_n),
      .engine_clear  (engine_clear),
      .engine_busy   (engine_busy),
      .window_active (window_active),
      .stop_counts   (stop_counts),
      .stopped_reason(stopped_reason),
      .status        (status),
      .overrun_event (overrun_event)
  );

endmodule
