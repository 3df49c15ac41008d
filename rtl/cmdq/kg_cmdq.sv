// ============================================================================
// kg_cmdq.sv : channel command queue
// ============================================================================

module kg_cmdq
  import kg_pkg::*;
  import kg_cmdq_pkg::*;
#(
    parameter int NUM_CHANNELS = 128
) (
    input logic clk,
    input logic rst_n,

    // Commands stay queued over a timebase restart until the scheduler
    // retires each channel, so the timebase is not used here.
    kg_if_timebase.sink timebase,
    kg_if_command.queue command,
    kg_if_stage.queue   stage,
    kg_if_record.source records,

    // BAND field of each channel configuration, for the G1 code-rate limit
    // and the record header
    input  logic [NUM_CHANNELS-1:0][BAND_W-1:0] channel_band,
    output logic [             8:0]             level,
    output logic [            31:0]             refused
);

  localparam int ENTRIES = CMD_QUEUE_DEPTH;
  localparam int LEVEL_W = ENTRY_W + 1;
  localparam int CHANNEL_ADDR_W = $clog2(NUM_CHANNELS);
  localparam int STARTS_OUTSTANDING = 4;

  if (NUM_CHANNELS < 2 || NUM_CHANNELS > CHANNELS_MAX) begin : gen_channel_check
    $error("kg_cmdq: NUM_CHANNELS must be 2 to %0d", CHANNELS_MAX);
  end

  typedef logic [CHANNEL_ADDR_W-1:0] channel_index_t;

  // ==========================================================================
  // Sequencer state
  // ==========================================================================

  state_e                        state_q;
  operation_e                    operation_q;
  pop_mode_e                     pop_mode_q;
  command_status_e               pop_status_q;
  turn_e                         turn_q;
  channel_index_t                channel_q;
  logic            [ BAND_W-1:0] band_q;
  stage_request_e                request_q;
  logic            [EPOCH_W-1:0] request_epoch_q;
  logic            [EPOCH_W-1:0] target_q;
  logic                          start_ok_q;
  channel_record_t               list_q;
  logic                          list_nonempty_q;
  logic                          channel_busy_q;
  logic                          channel_active_q;
  logic                          channel_known_q;
  entry_t                        walk_q;
  logic                          walk_end_q;
  logic                          entry_before_q;
  logic                          entry_at_q;
  chan_update_t                  update_q;

  // Entry check results
  entry_word_t                   command_q;
  logic                          bad_channel_q;
  logic                          push_is_start_q;
  logic                          push_record_q;
  logic                          push_queue_q;
  logic                          push_accept_q;
  command_status_e               push_status_q;
  logic                          rsp_valid_q;
  logic                          rsp_refused_q;

  // Port registers
  logic                          push_ready_q;
  logic                          request_ready_q;
  logic                          start_valid_q;
  channel_index_t                start_channel_q;
  logic            [INDEX_W-1:0] start_sample_q;
  logic            [EPOCH_W-1:0] start_epoch_q;

  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          request_in_range_q;
  logic                          flag_write_q;
  logic                          start_fifo_ready;
  logic                          result_ready;
  logic                          emit_valid;
  logic                          record_room;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Storage
  // ==========================================================================

  logic                          entry_en;
  logic                          entry_we;
  entry_t                        entry_addr;
  entry_word_t                   entry_rdata;

  logic                          channel_rd_en;
  channel_index_t                channel_rd_addr;
  channel_record_t               channel_rd_data;
  logic                          channel_wr_en;
  channel_record_t               channel_wr_data;
  channel_record_t               channel_record;

  // Command words
  kg_ram_sp #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(entry_word_t))
  ) entry_ram (
      .clk  (clk),
      .en   (entry_en),
      .we   (entry_we),
      .addr (entry_addr),
      .wdata(command_q),
      .rdata(entry_rdata)
  );

  // List ends and epochs of each channel
  kg_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH($bits(channel_record_t))
  ) channel_ram (
      .clk    (clk),
      .wr_en  (channel_wr_en),
      .wr_addr(channel_q),
      .wr_data(channel_wr_data),
      .rd_en  (channel_rd_en),
      .rd_addr(channel_rd_addr),
      .rd_data(channel_rd_data)
  );

  // Links of the channel lists and of the free list
  logic                 entry_take;
  logic                 entry_release;
  entry_t               release_index;
  logic                 entry_mark;
  entry_t               head_next;
  logic                 head_staged;
  logic                 head_start;
  entry_t               walk_next;
  entry_t               free_head;
  logic   [LEVEL_W-1:0] used;

  kg_cmdq_links #(
      .ENTRIES(ENTRIES)
  ) links (
      .clk          (clk),
      .rst_n        (rst_n),
      .take         (entry_take),
      .take_start   (push_is_start_q),
      .append       (list_nonempty_q),
      .append_tail  (list_q.tail),
      .release_entry(entry_release),
      .release_index(release_index),
      .mark         (entry_mark),
      .mark_index   (walk_q),
      .head_index   (list_q.head),
      .head_next    (head_next),
      .head_staged  (head_staged),
      .head_start   (head_start),
      .walk_index   (walk_q),
      .walk_next    (walk_next),
      .free_head    (free_head),
      .used         (used)
  );

  // Channel flags
  logic         [NUM_CHANNELS-1:0] busy_q;
  logic         [NUM_CHANNELS-1:0] active_q;
  logic         [NUM_CHANNELS-1:0] staged_known_q;
  logic         [NUM_CHANNELS-1:0] nonempty_q;
  flag_update_t                    flag_update;
  logic                            flag_write;
  logic                            stop_valid;

  assign stop_valid = stage.stop_queued &&
      {1'b0, stage.stop_queued_channel} < (CHANNEL_W + 1)'(NUM_CHANNELS);

  kg_cmdq_flags #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) flags (
      .clk           (clk),
      .rst_n         (rst_n),
      .write         (flag_write),
      .update        (flag_update),
      .channel       (channel_q),
      .stop          (stop_valid),
      .stop_channel  (channel_index_t'(stage.stop_queued_channel)),
      .write_q       (flag_write_q),
      .busy_q        (busy_q),
      .active_q      (active_q),
      .staged_known_q(staged_known_q),
      .nonempty_q    (nonempty_q)
  );

  // ==========================================================================
  // Start bookkeeping
  // ==========================================================================

  logic                                              start_push;
  logic                                              start_pop;
  channel_index_t                                    start_pending_channel;
  logic                                              start_pending_retiring;
  logic           [      $clog2(NUM_CHANNELS+1)-1:0] start_count;
  logic           [$clog2(STARTS_OUTSTANDING+1)-1:0] presented_count;
  logic           [$clog2(STARTS_OUTSTANDING+1)-1:0] result_count;
  logic                                              start_accepted;
  channel_index_t                                    presented_channel;
  logic                                              result_ok;
  logic                                              result_pop;

  assign start_accepted = start_valid_q && stage.start_ready;

  kg_cmdq_starts #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .OUTSTANDING (STARTS_OUTSTANDING)
  ) starts (
      .clk              (clk),
      .rst_n            (rst_n),
      .push             (start_push),
      .push_channel     (channel_q),
      .push_retiring    (channel_active_q),
      .pop              (start_pop),
      .pending_channel  (start_pending_channel),
      .pending_retiring (start_pending_retiring),
      .pending_count    (start_count),
      .push_ready       (start_fifo_ready),
      .present          (start_accepted),
      .present_channel  (start_channel_q),
      .done             (stage.start_done),
      .done_ok          (stage.start_ok),
      .result_pop       (result_pop),
      .presented_channel(presented_channel),
      .presented_count  (presented_count),
      .result_ok        (result_ok),
      .result_count     (result_count),
      .result_ready     (result_ready)
  );

  // ==========================================================================
  // Status records and stage answers
  // ==========================================================================

  logic           [LEVEL_W-1:0] record_count;
  logic           [LEVEL_W-1:0] queue_level;
  logic                         answer_load;
  logic                         answer_pending;
  logic                         stage_valid_q;
  channel_index_t               stage_channel_q;

  // A command counts in the level from its push until its status record
  // leaves, whether it is queued or failed its entry checks
  assign queue_level = used + record_count;
  assign record_room = record_count != LEVEL_W'(ENTRIES);
  assign answer_load = state_q == ST_FINISH && operation_q == OP_STAGE;

  kg_cmdq_status #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .SLOTS       (ENTRIES)
  ) status (
      .clk             (clk),
      .rst_n           (rst_n),
      .state_q         (state_q),
      .push_record_q   (push_record_q),
      .command_q       (command_q),
      .push_status_q   (push_status_q),
      .bad_channel_q   (bad_channel_q),
      .entry_rdata     (entry_rdata),
      .pop_status_q    (pop_status_q),
      .channel_q       (CHANNEL_W'(channel_q)),
      .band_q          (band_q),
      .entry_before_q  (entry_before_q),
      .emit_valid      (emit_valid),
      .count           (record_count),
      .records         (records),
      .answer_load     (answer_load),
      .answer_channel  (channel_q),
      .stage_ready     (stage.stage_ready),
      .answer_pending_q(answer_pending),
      .stage_valid_q   (stage_valid_q),
      .stage_channel_q (stage_channel_q)
  );

  // ==========================================================================
  // Sequencer controls
  // ==========================================================================

  logic  result_waiting;
  logic  present_clear_q;
  logic  want_stage;
  logic  want_push;
  logic  want_present;
  turn_e grant;
  logic  grant_valid;
  logic  pop_more;
  logic  finish_write;

  // A stage request or a START presentation waits while a stage answer is
  // held, so the scheduler sees them in the order the operations ran.
  assign result_waiting = result_count != '0 || stage.start_done;
  assign want_stage = stage.req_valid && !answer_pending;
  assign want_push = command.req_valid;
  assign want_present = start_count != '0 && !start_valid_q && !answer_pending &&
      (!start_pending_retiring || present_clear_q) && presented_count != ($clog2(
      STARTS_OUTSTANDING + 1
  ))'(STARTS_OUTSTANDING);

  // A START taken while its channel was still active waits at the head of
  // the start FIFO until the channel's old commands have been retired. The
  // lookup is registered, so it is not used in the cycle after the head
  // changes.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      present_clear_q <= 1'b0;
    end else begin
      present_clear_q <= !active_q[start_pending_channel] && !start_push && !start_pop;
    end
  end

  // Round robin from the requester after the last one served
  always_comb begin
    grant_valid = 1'b1;
    grant       = TURN_STAGE;
    unique case (turn_q)
      TURN_PUSH: begin
        if (want_push) grant = TURN_PUSH;
        else if (want_present) grant = TURN_PRESENT;
        else if (want_stage) grant = TURN_STAGE;
        else grant_valid = 1'b0;
      end
      TURN_PRESENT: begin
        if (want_present) grant = TURN_PRESENT;
        else if (want_stage) grant = TURN_STAGE;
        else if (want_push) grant = TURN_PUSH;
        else grant_valid = 1'b0;
      end
      default: begin
        if (want_stage) grant = TURN_STAGE;
        else if (want_push) grant = TURN_PUSH;
        else if (want_present) grant = TURN_PRESENT;
        else grant_valid = 1'b0;
      end
    endcase
  end

  // Retirement ends at a START, which belongs to the channel's next activation
  always_comb begin
    unique case (pop_mode_q)
      POP_ONE:    pop_more = list_nonempty_q;
      POP_STAGED: pop_more = list_nonempty_q && head_staged;
      default:    pop_more = list_nonempty_q && !head_start;
    endcase
  end

  assign finish_write = state_q == ST_FINISH && (operation_q == OP_RESULT || channel_active_q);

  assign start_push = state_q == ST_PUSH_APPLY && push_queue_q && push_is_start_q;
  assign start_pop = state_q == ST_IDLE && !result_waiting && grant_valid && grant == TURN_PRESENT;
  assign result_pop = state_q == ST_IDLE && result_count != '0;

  // The window counts the channel as active from the accepted push on
  assign stage.start_queued = rst_n && start_push;
  assign stage.start_queued_channel = CHANNEL_W'(channel_q);

  // Free list
  assign entry_take = state_q == ST_PUSH_APPLY && push_queue_q;

  always_comb begin
    entry_release = 1'b0;
    release_index = list_q.head;
    if (state_q == ST_POP_EMIT) begin
      entry_release = 1'b1;
    end
    if (state_q == ST_WALK_EVAL && entry_before_q) begin
      entry_release = 1'b1;
    end
  end

  assign entry_mark = state_q == ST_WALK_EVAL && !entry_before_q && entry_at_q;

  // Entry RAM port
  always_comb begin
    entry_en   = 1'b0;
    entry_we   = 1'b0;
    entry_addr = list_q.head;
    unique case (state_q)
      ST_PUSH_APPLY: begin
        entry_en   = entry_take;
        entry_we   = 1'b1;
        entry_addr = free_head;
      end
      ST_POP_READ: entry_en = pop_more;
      ST_WALK_READ: begin
        entry_en   = list_nonempty_q && !walk_end_q;
        entry_addr = walk_q;
      end
      ST_PRESENT_READ: entry_en = 1'b1;
      default: ;
    endcase
  end

  // Channel RAM port
  assign channel_rd_en   = state_q == ST_PUSH_LOOKUP || state_q == ST_CHANNEL_READ;
  assign channel_rd_addr = channel_q;

  // A record is written first by the START that makes its channel busy, so
  // the record of a channel that is neither busy nor active reads as zero.
  // The flags are sampled with the read, which keeps unwritten words out of
  // every decision.
  assign channel_record  = (channel_busy_q || channel_active_q) ? channel_rd_data : '0;

  always_comb begin
    channel_wr_en   = 1'b0;
    channel_wr_data = list_q;
    if (state_q == ST_PUSH_APPLY && push_accept_q) begin
      channel_wr_en              = 1'b1;
      channel_wr_data.last_epoch = command_q.epoch;
      if (push_queue_q) begin
        channel_wr_data.tail = free_head;
        if (!list_nonempty_q) begin
          channel_wr_data.head = free_head;
        end
      end
    end
    if (finish_write) begin
      channel_wr_en = 1'b1;
      if (operation_q == OP_STAGE && request_q != STAGE_RETIRE) begin
        channel_wr_data.staged_epoch = (request_q == STAGE_FINAL) ? request_epoch_q : target_q;
      end
    end
  end

  // Flag changes, applied a cycle later to keep the channel decode off the
  // sequencer paths. No operation reads the flags of a channel within two
  // cycles of changing them.
  always_comb begin
    flag_write  = 1'b0;
    flag_update = '0;
    if (entry_take) begin
      flag_write                 = 1'b1;
      flag_update.write_nonempty = 1'b1;
      flag_update.nonempty       = 1'b1;
      flag_update.set_busy       = push_is_start_q;
      flag_update.clear_known    = push_is_start_q;
    end
    if (finish_write) begin
      flag_write                 = 1'b1;
      flag_update.write_nonempty = 1'b1;
      flag_update.nonempty       = list_nonempty_q;
      if (operation_q == OP_RESULT) begin
        flag_update.set_active = start_ok_q;
        flag_update.clear_busy = !start_ok_q;
      end else if (request_q == STAGE_RETIRE) begin
        flag_update.clear_busy   = !list_nonempty_q;
        flag_update.clear_active = 1'b1;
        flag_update.clear_known  = 1'b1;
      end else begin
        flag_update.set_known = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Entry checks
  // ==========================================================================

  kg_cmdq_push #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) push (
      .clk            (clk),
      .rst_n          (rst_n),
      .accept         (state_q == ST_PUSH_ACCEPT),
      .lookup         (state_q == ST_PUSH_LOOKUP),
      .compare        (state_q == ST_PUSH_COMPARE),
      .decide         (state_q == ST_PUSH_DECIDE),
      .apply          (state_q == ST_PUSH_APPLY),
      .request        (command.req_command),
      .level          (queue_level),
      .band           (channel_band[channel_q]),
      .channel_record (channel_record),
      .channel_busy   (channel_busy_q),
      .channel_known  (channel_known_q),
      .command_q      (command_q),
      .bad_channel_q  (bad_channel_q),
      .push_is_start_q(push_is_start_q),
      .push_record_q  (push_record_q),
      .push_queue_q   (push_queue_q),
      .push_accept_q  (push_accept_q),
      .push_status_q  (push_status_q),
      .rsp_valid_q    (rsp_valid_q),
      .rsp_refused_q  (rsp_refused_q),
      .refused        (refused)
  );

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  kg_cmdq_sequencer #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) sequencer (
      .clk                  (clk),
      .rst_n                (rst_n),
      .result_waiting       (result_waiting),
      .result_pending       (result_count != '0),
      .presented_channel    (presented_channel),
      .result_ok            (result_ok),
      .grant_valid          (grant_valid),
      .grant                (grant),
      .start_pending_channel(start_pending_channel),
      .start_accepted       (start_accepted),
      .push_channel         (channel_index_t'(command.req_command.channel)),
      .request_kind         (stage.req_kind),
      .request_channel      (stage.req_channel),
      .request_epoch        (stage.req_epoch),
      .busy_q               (busy_q),
      .active_q             (active_q),
      .staged_known_q       (staged_known_q),
      .nonempty_q           (nonempty_q),
      .channel_band         (channel_band),
      .channel_record       (channel_record),
      .entry_rdata          (entry_rdata),
      .head_next            (head_next),
      .walk_next            (walk_next),
      .pop_more             (pop_more),
      .state_q              (state_q),
      .operation_q          (operation_q),
      .pop_mode_q           (pop_mode_q),
      .pop_status_q         (pop_status_q),
      .turn_q               (turn_q),
      .channel_q            (channel_q),
      .band_q               (band_q),
      .request_q            (request_q),
      .request_epoch_q      (request_epoch_q),
      .target_q             (target_q),
      .start_ok_q           (start_ok_q),
      .request_in_range_q   (request_in_range_q),
      .list_q               (list_q),
      .list_nonempty_q      (list_nonempty_q),
      .channel_busy_q       (channel_busy_q),
      .channel_active_q     (channel_active_q),
      .channel_known_q      (channel_known_q),
      .walk_q               (walk_q),
      .walk_end_q           (walk_end_q),
      .entry_before_q       (entry_before_q),
      .entry_at_q           (entry_at_q),
      .update_q             (update_q),
      .push_ready_q         (push_ready_q),
      .request_ready_q      (request_ready_q),
      .start_valid_q        (start_valid_q),
      .start_channel_q      (start_channel_q),
      .start_sample_q       (start_sample_q),
      .start_epoch_q        (start_epoch_q)
  );


  // ==========================================================================
  // Ports
  // ==========================================================================

  // Gated so that nothing is taken or answered in the first reset cycle
  assign command.req_ready   = rst_n && push_ready_q;
  assign command.rsp_valid   = rst_n && rsp_valid_q;
  assign command.rsp_refused = rsp_refused_q;

  assign stage.req_ready     = rst_n && request_ready_q;
  assign stage.stage_valid   = rst_n && stage_valid_q;
  assign stage.stage_channel = CHANNEL_W'(stage_channel_q);
  assign stage.stage_update  = update_q;
  assign stage.start_valid   = rst_n && start_valid_q;
  assign stage.start_channel = CHANNEL_W'(start_channel_q);
  assign stage.start_sample  = start_sample_q;
  assign stage.start_epoch   = start_epoch_q;

  assign level               = queue_level;

endmodule
