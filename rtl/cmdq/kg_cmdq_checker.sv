// ============================================================================
// kg_cmdq_checker.sv : assertions on the channel command queue
// ============================================================================

module kg_cmdq_checker
  import kg_pkg::*;
  import kg_cmdq_pkg::*;
#(
    parameter  int NUM_CHANNELS       = 128,
    localparam int STARTS_OUTSTANDING = 4,
    localparam int RECORD_COUNT_W     = $clog2(CMD_QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic     command_req_valid,
    input logic     command_req_ready,
    input command_t command_req_command,
    input logic     command_rsp_valid,
    input logic     command_rsp_refused,

    input logic                           stage_req_valid,
    input logic                           stage_req_ready,
    input stage_request_e                 stage_req_kind,
    input logic           [CHANNEL_W-1:0] stage_req_channel,
    input logic           [  EPOCH_W-1:0] stage_req_epoch,
    input logic                           stage_valid,
    input logic                           stage_ready,
    input logic           [CHANNEL_W-1:0] stage_channel,
    input chan_update_t                   stage_update,
    input logic                           start_valid,
    input logic                           start_ready,
    input logic           [CHANNEL_W-1:0] start_channel,
    input logic           [  INDEX_W-1:0] start_sample,
    input logic           [  EPOCH_W-1:0] start_epoch,
    input logic                           start_done,
    input logic                           stop_queued,
    input logic           [CHANNEL_W-1:0] stop_queued_channel,

    input logic                           records_valid,
    input logic                           records_ready,
    input logic [RECORD_BEATS*BEAT_W-1:0] records_data,

    input logic [                     8:0] level,
    input logic                            entry_take,
    input logic [                     7:0] free_head,
    input logic                            entry_release,
    input logic [                     7:0] release_index,
    input logic [$clog2(NUM_CHANNELS)-1:0] channel_q,
    input logic [        NUM_CHANNELS-1:0] active_q,
    input logic [        NUM_CHANNELS-1:0] busy_q,
    input logic [        NUM_CHANNELS-1:0] nonempty_q,
    input logic                            flag_write_q,
    input logic                            start_push,
    input logic                            start_fifo_ready,
    input logic                            result_ready,
    input logic                            emit_valid,
    input logic                            emit_ready,

    // Control state, for the known-value checks
    input logic                                               start_queued,
    input state_e                                             state_q,
    input operation_e                                         operation_q,
    input pop_mode_e                                          pop_mode_q,
    input command_status_e                                    pop_status_q,
    input turn_e                                              turn_q,
    input stage_request_e                                     request_q,
    input logic            [                             1:0] band_q,
    input logic            [                     EPOCH_W-1:0] request_epoch_q,
    input logic            [                     EPOCH_W-1:0] target_q,
    input logic                                               start_ok_q,
    input logic                                               request_in_range_q,
    input channel_record_t                                    list_q,
    input logic                                               list_nonempty_q,
    input logic                                               channel_busy_q,
    input logic                                               channel_active_q,
    input logic                                               channel_known_q,
    input logic            [                             7:0] walk_q,
    input logic                                               walk_end_q,
    input logic                                               entry_before_q,
    input logic                                               entry_at_q,
    input logic                                               push_ready_q,
    input logic                                               request_ready_q,
    input logic                                               stage_valid_q,
    input logic                                               start_valid_q,
    input logic                                               bad_channel_q,
    input logic                                               push_is_start_q,
    input logic                                               push_record_q,
    input logic                                               push_queue_q,
    input logic                                               push_accept_q,
    input command_status_e                                    push_status_q,
    input logic                                               rsp_refused_q,
    input logic            [                NUM_CHANNELS-1:0] staged_known_q,
    input logic                                               head_staged,
    input logic                                               head_start,
    input logic            [                             7:0] head_next,
    input logic            [                             7:0] walk_next,
    input logic            [      $clog2(NUM_CHANNELS+1)-1:0] start_count,
    input logic            [$clog2(STARTS_OUTSTANDING+1)-1:0] presented_count,
    input logic            [$clog2(STARTS_OUTSTANDING+1)-1:0] result_count,
    input logic            [        $clog2(NUM_CHANNELS)-1:0] start_pending_channel,
    input logic            [        $clog2(NUM_CHANNELS)-1:0] presented_channel,
    input logic                                               result_ok,
    input logic            [              RECORD_COUNT_W-1:0] record_count,
    input logic                                               answer_load,
    input logic                                               answer_pending,
    input channel_record_t                                    channel_record,
    input entry_word_t                                        entry_rdata
);

  localparam int ENTRIES = CMD_QUEUE_DEPTH;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int CHANNEL_ADDR_W = $clog2(NUM_CHANNELS);
  localparam int ORDINAL_W = 16;

  typedef logic [CHANNEL_ADDR_W-1:0] channel_index_t;

  logic push_accept;
  logic request_accept;
  logic stage_accept;
  logic start_accept;

  assign push_accept    = command_req_valid && command_req_ready;
  assign request_accept = stage_req_valid && stage_req_ready;
  assign stage_accept   = stage_valid && stage_ready;
  assign start_accept   = start_valid && start_ready;

  // ==========================================================================
  // Entry ownership
  // ==========================================================================

  // Every entry is free or owned by one channel. Within a channel, entries
  // leave in the order they were taken.
  logic           [     ENTRIES-1:0]                owned;
  channel_index_t                                   owner          [ENTRIES];
  logic           [   ORDINAL_W-1:0]                ordinal        [ENTRIES];
  logic           [NUM_CHANNELS-1:0][ORDINAL_W-1:0] taken_count;
  logic           [NUM_CHANNELS-1:0][ORDINAL_W-1:0] released_count;
  logic           [       ENTRY_W:0]                free_entries;
  logic           [       ENTRY_W:0]                owned_total;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned          <= '0;
      taken_count    <= '0;
      released_count <= '0;
      free_entries   <= (ENTRY_W + 1)'(ENTRIES);
    end else begin
      if (entry_take) begin
        owned[free_head]       <= 1'b1;
        owner[free_head]       <= channel_q;
        ordinal[free_head]     <= taken_count[channel_q];
        taken_count[channel_q] <= taken_count[channel_q] + 1'b1;
      end
      if (entry_release) begin
        owned[release_index]      <= 1'b0;
        released_count[channel_q] <= released_count[channel_q] + 1'b1;
      end
      if (entry_take && !entry_release) begin
        free_entries <= free_entries - 1'b1;
      end else if (entry_release && !entry_take) begin
        free_entries <= free_entries + 1'b1;
      end
    end
  end

  always_comb begin
    owned_total = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      owned_total += (ENTRY_W + 1)'(taken_count[channel] - released_count[channel]);
    end
  end

  // The level also counts the status records still waiting in the queue
  a_entries_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_entries + owned_total == (ENTRY_W + 1)'(ENTRIES)
      && level == owned_total + record_count && level <= 9'(ENTRIES));

  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) entry_take |-> !owned[free_head]);

  a_free_head_free :
  assert property (@(posedge clk) disable iff (!rst_n) level != 9'(ENTRIES) |-> !owned[free_head]);

  a_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_release |-> owned[release_index] && owner[release_index] == channel_q);

  a_release_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_release |-> ordinal[release_index] == released_count[channel_q]);

  a_take_or_release :
  assert property (@(posedge clk) disable iff (!rst_n) !(entry_take && entry_release));

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      !nonempty_q[channel_q] && !flag_write_q
      |-> taken_count[channel_q] == released_count[channel_q]);

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy_q[channel_q] && !active_q[channel_q] && !flag_write_q
      |-> taken_count[channel_q] == released_count[channel_q]);

  // A result pops the START it answers, and a retirement stops at the START
  // of the channel's next activation
  a_result_pops_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_POP_EMIT && pop_mode_q == POP_ONE |-> head_start);

  a_retire_keeps_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_POP_EMIT && pop_mode_q != POP_ONE |-> !head_start);

  // ==========================================================================
  // Push and response
  // ==========================================================================

  logic pushes_open;
  logic full_at_push;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushes_open <= 1'b0;
    end else if (push_accept && !command_rsp_valid) begin
      pushes_open <= 1'b1;
    end else if (command_rsp_valid && !push_accept) begin
      pushes_open <= 1'b0;
    end
  end

  // Records can leave between a push and its response, so the full test is
  // judged on the level in the cycle the push was accepted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full_at_push <= 1'b0;
    end else if (push_accept) begin
      full_at_push <= level == 9'(ENTRIES);
    end
  end

  a_response_once :
  assert property (@(posedge clk) disable iff (!rst_n) command_rsp_valid |-> pushes_open);

  a_push_one_open :
  assert property (@(posedge clk) disable iff (!rst_n) push_accept |-> !pushes_open);

  a_refused_only_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_rsp_valid |-> command_rsp_refused == full_at_push);

  // A push is answered in a fixed time, whatever the record sink does
  a_response_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) push_accept |-> ##5 command_rsp_valid);

  a_push_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_req_valid && !command_req_ready
      |=> command_req_valid && $stable(
      command_req_command
  ));

  // ==========================================================================
  // Stage requests
  // ==========================================================================

  logic                           request_open;
  stage_request_e                 open_kind;
  logic           [CHANNEL_W-1:0] open_channel;
  logic           [  EPOCH_W-1:0] open_epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_open <= 1'b0;
    end else begin
      if (request_accept) begin
        request_open <= 1'b1;
        open_kind    <= stage_req_kind;
        open_channel <= stage_req_channel;
        open_epoch   <= stage_req_epoch;
      end else if (stage_accept) begin
        request_open <= 1'b0;
      end
    end
  end

  a_one_request_open :
  assert property (@(posedge clk) disable iff (!rst_n) request_accept |-> !request_open);

  a_stage_answers_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid |-> request_open && stage_channel == open_channel);

  a_stage_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && stage_update.valid
      |-> (open_kind == STAGE_NEXT && stage_update.epoch == open_epoch)
          || (open_kind == STAGE_APPLIED && stage_update.epoch == open_epoch + 1'b1));

  a_stage_empty_on_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && (open_kind == STAGE_FINAL || open_kind == STAGE_RETIRE)
      |-> !stage_update.valid);

  // Records emitted before a stage operation ends are taken before its
  // answer. The counts wrap together, so their difference is exact.
  logic [ORDINAL_W-1:0] records_emitted;
  logic [ORDINAL_W-1:0] records_taken;
  logic [ORDINAL_W-1:0] records_before_answer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      records_emitted <= '0;
      records_taken   <= '0;
    end else begin
      if (emit_valid) begin
        records_emitted <= records_emitted + 1'b1;
      end
      if (records_valid && records_ready) begin
        records_taken <= records_taken + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (answer_load) begin
      records_before_answer <= records_emitted;
    end
  end

  logic [ORDINAL_W-1:0] taken_since_answer;

  assign taken_since_answer = records_taken - records_before_answer;

  a_stage_after_records :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid |-> !taken_since_answer[ORDINAL_W-1]);

  a_records_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_count == RECORD_COUNT_W'(records_emitted - records_taken));

  // One stage answer at a time, and nothing else on the stage port meanwhile
  a_answer_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_load |-> !answer_pending && !stage_valid);

  a_answer_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_pending |-> !stage_req_ready && state_q != ST_PRESENT_LOAD);

  a_positioned_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid |-> !stage_update.loop_valid && stage_update.slew_fraction == '0
          && stage_update.slew_chip == '0 && stage_update.slew_period == '0
          && !stage_update.slew_lengthened && stage_update.slew_pilot == '0
          && stage_update.slew_data == '0);

  // The scheduler asks only for channels it has started
  a_request_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_accept |-> active_q[channel_index_t'(stage_req_channel)]);

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_req_valid && !stage_req_ready
      |=> stage_req_valid && $stable(
      {stage_req_kind, stage_req_channel, stage_req_epoch}
  ));

  // ==========================================================================
  // Starts
  // ==========================================================================

  logic [$clog2(STARTS_OUTSTANDING+1)-1:0] starts_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      starts_open <= '0;
    end else if (start_accept && !start_done) begin
      starts_open <= starts_open + 1'b1;
    end else if (start_done && !start_accept) begin
      starts_open <= starts_open - 1'b1;
    end
  end

  a_start_done_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_done |-> starts_open != '0 || start_accept);

  a_starts_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) starts_open <= ($clog2(
      STARTS_OUTSTANDING + 1
  ))'(STARTS_OUTSTANDING));

  a_start_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) start_push |-> start_fifo_ready);

  a_result_room :
  assert property (@(posedge clk) disable iff (!rst_n) start_done |-> result_ready);

  // A START's status record goes into the FIFO before any later stage
  // request is taken, so the answer to the START's first request, which the
  // scheduler awaits before a dispatch or a stop, waits for that record.
  a_request_after_result :
  assert property (@(posedge clk) disable iff (!rst_n) request_accept |-> result_count == '0);

  a_start_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid |-> busy_q[channel_index_t'(start_channel)]
          && !active_q[channel_index_t'(start_channel)]);

  // The scheduler stops only channels whose START was applied
  a_stop_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      stop_queued |-> 32'(stop_queued_channel) < NUM_CHANNELS
          && busy_q[channel_index_t'(stop_queued_channel)]
          && active_q[channel_index_t'(stop_queued_channel)]);

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      records_valid && !records_ready |=> records_valid && $stable(
      records_data
  ));

  a_stage_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && !stage_ready |=> stage_valid && $stable(
      {stage_channel, stage_update}
  ));

  a_start_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && !start_ready
      |=> start_valid && $stable(
      {start_channel, start_sample, start_epoch}
  ));

  a_record_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      records_valid |-> records_data[3:0] == REC_COMMAND);

  // The level bounds the waiting records, so an emitted record always has room
  a_emit_room :
  assert property (@(posedge clk) disable iff (!rst_n) emit_valid |-> emit_ready);

  // Quiet in reset
  a_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> !records_valid && !stage_req_ready && !stage_valid && !start_valid
          && !command_req_ready && !command_rsp_valid);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        records_valid,
        stage_req_ready,
        stage_valid,
        start_valid,
        command_req_ready,
        command_rsp_valid,
        level
      }
  ));

  // ==========================================================================
  // Known values
  // ==========================================================================

  // Every control register and handshake is known once reset is released.
  // The simulator takes the else branch of an unknown condition, so without
  // these checks an unknown in the control path passes in RTL and fails in
  // the netlist. start_done and start_ok are not checked, because the
  // scheduler drives them unknown after a START for a channel whose
  // configuration words were never written.
  a_handshakes_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        command_req_valid,
        command_req_ready,
        command_rsp_valid,
        command_rsp_refused,
        stage_req_valid,
        stage_req_ready,
        stage_valid,
        stage_ready,
        start_valid,
        start_ready,
        start_queued,
        stop_queued,
        records_valid,
        records_ready
      }
  ));

  a_push_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) command_req_valid |-> !$isunknown(
      command_req_command
  ));

  a_request_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) stage_req_valid |-> !$isunknown(
      {stage_req_kind, stage_req_channel, stage_req_epoch}
  ));

  a_stage_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid |-> !$isunknown(
      {stage_channel, stage_update}
  ));

  a_start_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> !$isunknown(
      {start_channel, start_sample, start_epoch}
  ));

  a_record_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) records_valid |-> !$isunknown(records_data));

  a_sequencer_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        state_q,
        operation_q,
        pop_mode_q,
        pop_status_q,
        turn_q,
        channel_q,
        request_q,
        band_q,
        request_epoch_q,
        target_q,
        start_ok_q,
        request_in_range_q,
        list_q,
        list_nonempty_q,
        channel_busy_q,
        channel_active_q,
        channel_known_q,
        walk_q,
        walk_end_q,
        entry_before_q,
        entry_at_q,
        stage_update
      }
  ));

  a_ports_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {push_ready_q, request_ready_q, stage_valid_q, start_valid_q, start_channel}
  ));

  a_push_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        bad_channel_q,
        push_is_start_q,
        push_record_q,
        push_queue_q,
        push_accept_q,
        push_status_q,
        rsp_refused_q
      }
  ));

  a_flags_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {busy_q, active_q, staged_known_q, nonempty_q, flag_write_q}
  ));

  a_links_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {free_head, level, head_staged, head_start, head_next, walk_next, entry_take, entry_release}
  ));

  a_queues_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        start_count,
        presented_count,
        result_count,
        start_pending_channel,
        presented_channel,
        result_ok,
        record_count,
        emit_valid
      }
  ));

  // RAM words are read only after they were written
  a_channel_record_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_PUSH_COMPARE || state_q == ST_CHANNEL_LOAD |-> !$isunknown(
      channel_record
  ));

  a_entry_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_WALK_COMPARE || state_q == ST_POP_EMIT || state_q == ST_PRESENT_LOAD
      |-> !$isunknown(
      entry_rdata
  ));

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_refused :
  cover property (@(posedge clk) disable iff (!rst_n) command_rsp_valid && command_rsp_refused);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) level == 9'(ENTRIES));

  // The retire answer follows its last release by several cycles, so the
  // releases of the open request are remembered.
  logic retire_released_q;

  always_ff @(posedge clk) begin
    if (!rst_n || request_accept) begin
      retire_released_q <= 1'b0;
    end else if (request_open && open_kind == STAGE_RETIRE && entry_release) begin
      retire_released_q <= 1'b1;
    end
  end

  c_retire_with_entries :
  cover property (@(posedge clk) disable iff (!rst_n)
      stage_accept && open_kind == STAGE_RETIRE && retire_released_q);

  c_record_stall :
  cover property (@(posedge clk) disable iff (!rst_n) records_valid && !records_ready);

  c_request_and_push :
  cover property (@(posedge clk) disable iff (!rst_n) stage_req_valid && command_req_valid);

endmodule
