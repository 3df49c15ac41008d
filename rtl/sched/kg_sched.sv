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
  localparam int REQUEST_W = $bits(stage_request_e) + CHANNEL_W + EPOCH_W;
  localparam int SOURCES = NUM_ENGINES + 2;
  localparam int SOURCE_QUEUE = NUM_ENGINES;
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

  logic                                 restart;
  logic [NUM_ENGINES-1:0]               writeback_valid;
  logic [NUM_ENGINES-1:0]               writeback_ready;
  logic [    SOURCES-1:0]               source_valid;
  logic [    SOURCES-1:0]               source_ready;
  logic [    SOURCES-1:0][RECORD_W-1:0] source_data;

  // TIC latches, split off the engine records
  logic [NUM_ENGINES-1:0]               writeback_latched;
  logic [NUM_ENGINES-1:0]               engine_latch;
  logic [NUM_ENGINES-1:0]               latch_ready;
  logic [NUM_ENGINES-1:0]               record_ready;

  assign restart = timebase.restart;

  // Latch records are taken by the TIC path, all others by the dump queue
  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      record_ready[engine] = engine_latch[engine] ? latch_ready[engine] : source_ready[engine];
    end
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_engine_ports
    assign writeback_valid[engine]    = writeback[engine].valid;
    assign writeback_ready[engine]    = writeback[engine].ready;

    assign writeback_latched[engine]  = writeback[engine].tic_latched;
    assign source_valid[engine]       = engine_dumps[engine].valid && !engine_latch[engine];
    assign source_data[engine]        = engine_dumps[engine].data;
    assign engine_dumps[engine].ready = record_ready[engine];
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

  assign request_ready              = stage.req_ready;
  assign stage_index                = CH_W'(answer_channel);
  assign answer_valid               = stage.stage_valid;
  assign answer_channel             = stage.stage_channel;
  assign ring_ready                 = dump_ring.ready;
  assign dump_ring.valid            = ring_valid;
  assign dump_ring.data             = ring_data;
  assign dump_ring.side             = ring_side;

  assign source_valid[SOURCE_QUEUE] = queue_records.valid;
  assign source_data[SOURCE_QUEUE]  = queue_records.data;
  assign queue_records.ready        = source_ready[SOURCE_QUEUE];

  // ==========================================================================
  // Channel flags
  // ==========================================================================

  logic           [NUM_CHANNELS-1:0]             active_q;
  halt_e          [NUM_CHANNELS-1:0]             halt_kind_q;
  logic           [NUM_CHANNELS-1:0]             outstanding_q;
  logic           [NUM_CHANNELS-1:0]             slew_command_q;
  logic           [NUM_CHANNELS-1:0]             slew_loop_q;
  logic           [NUM_CHANNELS-1:0]             loop_written_q;
  logic           [NUM_CHANNELS-1:0][BAND_W-1:0] band_q;
  loop_mode_e     [NUM_CHANNELS-1:0]             mode_q;
  logic           [NUM_CHANNELS-1:0][       7:0] overrun_stops_q;
  logic           [NUM_CHANNELS-1:0][       2:0] last_reason_q;
  logic           [NUM_CHANNELS-1:0]             ready;
  logic           [NUM_CHANNELS-1:0]             behind;
  logic           [NUM_CHANNELS-1:0]             window_active;
  logic           [NUM_CHANNELS-1:0]             ahead;
  logic           [NUM_CHANNELS-1:0]             start_blocked;
  logic           [NUM_CHANNELS-1:0]             stop_eligible;

  // ==========================================================================
  // Context RAMs
  // ==========================================================================

  logic                                          control_read_valid;
  logic           [   CHANNEL_W-1:0]             control_read_channel;
  logic                                          window_read_valid;
  logic           [   CHANNEL_W-1:0]             window_read_channel;
  logic                                          control_read_grant;
  logic                                          window_read_grant;
  logic                                          side_request;
  logic                                          c_valid_q;
  logic           [   CHANNEL_W-1:0]             c_channel;
  logic                                          pick_valid;
  logic           [        CH_W-1:0]             pick_channel;
  logic           [NUM_CHANNELS-1:0]             pick_set;

  cfg_words_t                                    cfg_rdata;
  chan_state_t                                   state_rdata;
  chan_update_t                                  command_rdata;
  chan_update_t                                  loop_rdata;
  slew_position_t                                slew_command_rdata;
  slew_position_t                                slew_loop_rdata;

  logic                                          cfg_write_valid;
  logic           [   CHANNEL_W-1:0]             cfg_write_channel;
  cfg_words_t                                    cfg_write_data;
  logic                                          state_write_enable;
  logic           [        CH_W-1:0]             state_write_address;
  chan_state_t                                   state_write_data;
  logic                                          slew_write_valid;
  logic                                          slew_write_loop;
  logic           [   CHANNEL_W-1:0]             slew_write_channel;
  slew_position_t                                slew_write_data;
  logic           [        CH_W-1:0]             loop_index;

  assign loop_index = CH_W'(loop_stage.channel);

  kg_sched_context #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) context_inst (
      .clk                 (clk),
      .rst_n               (rst_n),
      .restart             (restart),
      .pick_valid          (pick_valid),
      .pick_channel        (pick_channel),
      .control_read_valid  (control_read_valid),
      .control_read_channel(CH_W'(control_read_channel)),
      .window_read_valid   (window_read_valid),
      .window_read_channel (CH_W'(window_read_channel)),
      .control_read_grant  (control_read_grant),
      .window_read_grant   (window_read_grant),
      .side_request        (side_request),
      .cfg_rdata           (cfg_rdata),
      .state_rdata         (state_rdata),
      .command_rdata       (command_rdata),
      .loop_rdata          (loop_rdata),
      .slew_command_rdata  (slew_command_rdata),
      .slew_loop_rdata     (slew_loop_rdata),
      .cfg_write_valid     (cfg_write_valid),
      .cfg_write_channel   (cfg_write_channel),
      .cfg_write_data      (cfg_write_data),
      .state_write_enable  (state_write_enable),
      .state_write_address (state_write_address),
      .state_write_data    (state_write_data),
      .answer_valid        (answer_valid),
      .answer_index        (stage_index),
      .answer_update       (stage.stage_update),
      .loop_valid          (loop_stage.valid),
      .loop_index          (loop_index),
      .loop_update         (loop_stage.update),
      .slew_write_valid    (slew_write_valid),
      .slew_write_loop     (slew_write_loop),
      .slew_write_channel  (CH_W'(slew_write_channel)),
      .slew_write_data     (slew_write_data),
      .channel_band        (channel_band)
  );

  assign answer_ready      = rst_n;
  assign stage.stage_ready = answer_ready;
  assign loop_stage.ready  = rst_n;

  // ==========================================================================
  // Pick (stages A and B)
  // ==========================================================================

  // The pick is flushed from a registered copy of the restart, a cycle
  // late. A pick in the restart cycle itself is dropped by the dispatch
  // stages, and in the cycle after it no channel is ready.
  logic any_engine_free;
  logic pick_enable;
  logic pick_flush;

  kg_clear_tree #(
      .COPIES(1)
  ) pick_flush_inst (
      .clk    (clk),
      .clear  (restart),
      .clear_q(pick_flush)
  );

  assign pick_enable = rst_n && any_engine_free && !side_request;

  kg_sched_pick #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) pick_inst (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (pick_flush),
      .ready       (ready),
      .behind      (behind),
      .enable      (pick_enable),
      .pick_valid  (pick_valid),
      .pick_channel(pick_channel),
      .pick_set    (pick_set)
  );

  // ==========================================================================
  // Dispatch pipeline (stages C to F)
  // ==========================================================================

  logic            c_pass;
  logic [CH_W-1:0] c_index;

  assign c_index = CH_W'(c_channel);

  // Ring and TIC views by band code
  logic [BAND_SLOTS-1:0]                    complete_any;
  logic [BAND_SLOTS-1:0]                    band_valid_any;
  logic [BAND_SLOTS-1:0]                    band_first_any;
  logic [BAND_SLOTS-1:0][BLOCK_INDEX_W-1:0] newest_any;
  logic [BAND_SLOTS-1:0][BLOCK_INDEX_W-1:0] first_any;

  kg_sched_bands bands_inst (
      .clk           (clk),
      .rst_n         (rst_n),
      .restart       (restart),
      .ring_status   (ring_status),
      .complete_any  (complete_any),
      .band_valid_any(band_valid_any),
      .band_first_any(band_first_any),
      .newest_any    (newest_any),
      .first_any     (first_any)
  );

  // Stages D to F
  logic                                       f_dispatch;
  logic                                       f_cancel;
  logic                                       f_overrun;
  logic       [   CHANNEL_W-1:0]              f_channel;
  logic       [       LAG_W-1:0]              f_lag;
  logic       [        CH_W-1:0]              f_index;
  logic       [ NUM_ENGINES-1:0][EPOCH_W-1:0] engine_epoch;
  logic       [ NUM_ENGINES-1:0][EPOCH_W-1:0] engine_next_epoch;
  logic       [ NUM_ENGINES-1:0]              engine_mode_valid;
  loop_mode_e [ NUM_ENGINES-1:0]              engine_mode;
  logic       [ NUM_ENGINES-1:0][        1:0] engine_rate_command;
  logic       [NUM_CHANNELS-1:0][        1:0] rate_command_q;
  logic       [      BAND_W-1:0]              c_band;
  logic       [   TIC_SLOTS-1:0]              c_tic_pending;

  // The band of the channel picked in stage B is read through the pick's
  // one-hot vector, beside the channel number, so that stage C goes
  // straight to the ring views
  logic       [      BAND_W-1:0]              pick_band;
  logic       [      BAND_W-1:0]              c_band_q;

  always_comb begin
    pick_band = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      pick_band = pick_band | (pick_set[channel] ? band_q[channel] : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_band_q <= '0;
    end else if (pick_valid) begin
      c_band_q <= pick_band;
    end
  end

  assign f_index = CH_W'(f_channel);
  assign c_band  = c_band_q;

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
      .f_channel          (f_channel),
      .f_lag              (f_lag),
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

  logic                           control_state_write;
  logic           [CHANNEL_W-1:0] control_state_channel;
  chan_state_t                    control_state_data;
  logic                           control_request_valid;
  logic                           control_request_grant;
  stage_request_e                 control_request_kind;
  logic           [CHANNEL_W-1:0] control_request_channel;
  logic           [  EPOCH_W-1:0] control_request_epoch;
  logic                           request_queue_ready;

  logic                           wb_taken;
  logic           [CHANNEL_W-1:0] wb_channel;
  logic           [     CH_W-1:0] wb_index;
  chan_state_t                    wb_state;
  logic                           wb_boundary;
  logic                           wb_stopped;
  logic                           wb_overrun;
  loop_mode_e                     wb_mode_after;
  logic                           wb_epoch_began;
  logic           [          1:0] wb_rate_command;
  logic                           wb_request;
  stage_request_e                 wb_request_kind;
  logic           [  EPOCH_W-1:0] wb_request_epoch;

  kg_sched_writeback #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ENGINES (NUM_ENGINES)
  ) writeback_inst (
      .clk                (clk),
      .rst_n              (rst_n),
      .take_enable        (request_queue_ready && !control_state_write && !control_request_valid),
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
      .mode_after         (wb_mode_after),
      .epoch_began        (wb_epoch_began),
      .rate_command       (wb_rate_command),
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
  logic [REQUEST_W-1:0] request_push_data;
  logic [REQUEST_W-1:0] request_pop_data;
  logic [CHANNEL_W-1:0] request_push_channel;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [          2:0] request_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign control_request_grant = control_request_valid && request_queue_ready;
  assign request_push = control_request_grant || (wb_commit && wb_request);
  assign request_push_channel = control_request_valid ? control_request_channel : wb_channel;
  assign request_push_data = control_request_valid ?
      {control_request_kind, control_request_channel, control_request_epoch} :
      {wb_request_kind, wb_channel, wb_request_epoch};

  kg_fifo #(
      .WIDTH(REQUEST_W),
      .DEPTH(4)
  ) request_fifo_inst (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(request_push),
      .wr_ready(request_queue_ready),
      .wr_data (request_push_data),
      .rd_valid(request_valid),
      .rd_ready(request_ready),
      .rd_data (request_pop_data),
      .count   (request_count)
  );

  assign request_channel   = request_pop_data[EPOCH_W+:CHANNEL_W];
  assign stage.req_valid   = request_valid;
  assign stage.req_kind    = stage_request_e'(request_pop_data[REQUEST_W-1-:2]);
  assign stage.req_channel = request_channel;
  assign stage.req_epoch   = request_pop_data[EPOCH_W-1:0];

  // ==========================================================================
  // Start, stop and slew sequencer
  // ==========================================================================

  logic                           started;
  logic       [    CHANNEL_W-1:0] started_channel;
  logic       [       BAND_W-1:0] started_band;
  logic       [BLOCK_INDEX_W-1:0] started_block;
  loop_mode_e                     started_mode;
  logic                           stopped;
  logic       [    CHANNEL_W-1:0] stopped_channel;
  logic       [              7:0] stopped_reason;
  logic                           slewed;
  logic                           slewed_loop;
  logic       [    CHANNEL_W-1:0] slewed_channel;
  logic                           start_handshake;

  assign start_handshake = stage.start_valid && stage.start_ready;

  kg_sched_control #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) control_inst (
      .clk                 (clk),
      .rst_n               (rst_n),
      .start_valid         (stage.start_valid),
      .start_ready         (stage.start_ready),
      .start_channel       (stage.start_channel),
      .start_sample        (stage.start_sample),
      .start_epoch         (stage.start_epoch),
      .start_done          (stage.start_done),
      .start_ok            (stage.start_ok),
      .start_blocked       (start_blocked),
      .stop_eligible       (stop_eligible),
      .stop_kind           (halt_kind_q),
      .slew_command_pending(slew_command_q),
      .slew_loop_pending   (slew_loop_q),
      .request_outstanding (outstanding_q),
      .read_valid          (control_read_valid),
      .read_grant          (control_read_grant),
      .read_channel        (control_read_channel),
      .read_cfg            (cfg_rdata),
      .read_epoch          (state_rdata.epoch),
      .read_started        (state_rdata.started),
      .read_next_sample    (state_rdata.next_sample),
      .read_command_slew   (command_rdata.slew_value),
      .read_loop_slew      (loop_rdata.slew_value),
      .state_write_valid   (control_state_write),
      .state_write_grant   (control_state_write),
      .state_write_channel (control_state_channel),
      .state_write_data    (control_state_data),
      .slew_write_valid    (slew_write_valid),
      .slew_write_loop     (slew_write_loop),
      .slew_write_channel  (slew_write_channel),
      .slew_write_data     (slew_write_data),
      .request_valid       (control_request_valid),
      .request_grant       (control_request_grant),
      .request_kind        (control_request_kind),
      .request_channel     (control_request_channel),
      .request_epoch       (control_request_epoch),
      .record_valid        (source_valid[SOURCE_STOP]),
      .record_ready        (source_ready[SOURCE_STOP]),
      .record_data         (source_data[SOURCE_STOP]),
      .started             (started),
      .started_channel     (started_channel),
      .started_band        (started_band),
      .started_block       (started_block),
      .started_mode        (started_mode),
      .stopped             (stopped),
      .stopped_channel     (stopped_channel),
      .stopped_reason      (stopped_reason),
      .slewed              (slewed),
      .slewed_loop         (slewed_loop),
      .slewed_channel      (slewed_channel)
  );

  // ==========================================================================
  // Channel window
  // ==========================================================================

  kg_sched_window #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) window_inst (
      .clk              (clk),
      .rst_n            (rst_n),
      .req_valid        (channel_window.req_valid),
      .req_ready        (channel_window.req_ready),
      .req_write        (channel_window.req_write),
      .req_select       (CHANNEL_W'(channel_window.req_select)),
      .req_word         (6'(channel_window.req_word)),
      .req_wdata        (channel_window.req_wdata),
      .rsp_valid        (channel_window.rsp_valid),
      .rsp_rdata        (channel_window.rsp_rdata),
      .rsp_error        (channel_window.rsp_error),
      .read_valid       (window_read_valid),
      .read_grant       (window_read_grant),
      .read_channel     (window_read_channel),
      .status_channel   (loop_status_channel),
      .read_cfg         (cfg_rdata),
      .read_epoch       (state_rdata.epoch),
      .read_code_rate   (state_rdata.code_rate),
      .read_carrier_rate(state_rdata.carrier_rate),
      .cfg_write_valid  (cfg_write_valid),
      .cfg_write_channel(cfg_write_channel),
      .cfg_write_data   (cfg_write_data),
      .window_active    (window_active),
      .channel_active   (active_q),
      .last_reason      (last_reason_q),
      .overrun_stops    (overrun_stops_q),
      .loop_status      (loop_status)
  );

  // ==========================================================================
  // Channel flag updates
  // ==========================================================================

  logic stop_counts;

  assign stop_counts = stopped && (stopped_reason != REASON_CONFIG);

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
      .f_index             (f_index),
      .f_lag               (f_lag),
      .wb_commit           (wb_commit),
      .wb_index            (wb_index),
      .wb_overrun          (wb_overrun),
      .wb_stopped          (wb_stopped),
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
  // TIC latches and channel progress
  // ==========================================================================

  logic [NUM_ENGINES-1:0]                  engine_record_valid;
  logic [NUM_ENGINES-1:0][RECORD_BITS-1:0] engine_record_data;

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_engine_records
    assign engine_record_valid[engine] = engine_dumps[engine].valid;
    assign engine_record_data[engine]  = engine_dumps[engine].data;
  end

  kg_sched_tic #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ENGINES (NUM_ENGINES)
  ) tic_inst (
      .clk               (clk),
      .rst_n             (rst_n),
      .tic               (tic),
      .engine_valid      (engine_record_valid),
      .engine_data       (engine_record_data),
      .engine_latch      (engine_latch),
      .engine_latch_ready(latch_ready),
      .latches           (tic_latches),
      .active            (window_active),
      .ahead             (ahead),
      .band              (band_q),
      .wb_commit         (wb_commit),
      .wb_channel        (wb_channel),
      .wb_latched        ((writeback_ready & writeback_latched) != '0),
      .wb_overrun        (wb_overrun),
      .wb_next           (wb_state.next_sample),
      .stopped           (stopped),
      .stop_record       (source_data[SOURCE_STOP]),
      .c_index           (c_index),
      .c_pending         (c_tic_pending)
  );

  // ==========================================================================
  // Records and configuration toward the loop engine
  // ==========================================================================

  kg_sched_records #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ENGINES (NUM_ENGINES)
  ) records_inst (
      .clk              (clk),
      .rst_n            (rst_n),
      .source_valid     (source_valid),
      .source_ready     (source_ready),
      .source_data      (source_data),
      .channel_mode     (mode_q),
      .loop_owed        (loop_owed),
      .loop_owed_index  (loop_owed_index),
      .ring_valid       (ring_valid),
      .ring_ready       (ring_ready),
      .ring_data        (ring_data),
      .ring_side        (ring_side),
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
