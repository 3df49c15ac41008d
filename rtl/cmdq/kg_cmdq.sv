// ============================================================================
// kg_cmdq.sv : channel command queue
// ============================================================================

module kg_cmdq
  import kg_pkg::*;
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
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int LEVEL_W = ENTRY_W + 1;
  localparam int CHANNEL_ADDR_W = $clog2(NUM_CHANNELS);
  localparam int STARTS_OUTSTANDING = 4;
  localparam int RECORD_SLOTS = 2;
  localparam int COUNT_HALF_W = 16;

  localparam logic [LEVEL_W-1:0] FULL_LEVEL = LEVEL_W'(ENTRIES);
  localparam logic [31:0] CODE_RATE_MAX = 32'h8000_0000;
  localparam logic [31:0] CODE_RATE_MAX_G1 = 32'h4000_0000;
  localparam logic signed [TAP_OFFSET_W-1:0] TAP_HIGH = TAP_OFFSET_W'(TAP_OFFSET_MAX);
  localparam logic signed [TAP_OFFSET_W-1:0] TAP_LOW = -TAP_HIGH;
  localparam logic [3:0] LOOP_MODE_LAST = 4'(LOOP_BYPASS);
  localparam logic [7:0] BANDWIDTH_LAST = 8'(BANDWIDTH_ENTRIES - 1);
  localparam logic [CHANNEL_W:0] CHANNEL_LIMIT = (CHANNEL_W + 1)'(NUM_CHANNELS);

  if (NUM_CHANNELS < 2 || NUM_CHANNELS > CHANNELS_MAX) begin : gen_channel_check
    $error("kg_cmdq: NUM_CHANNELS must be 2 to %0d", CHANNELS_MAX);
  end

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [CHANNEL_ADDR_W-1:0] channel_index_t;

  typedef struct packed {
    logic [EPOCH_W-1:0] last_epoch;    // order check, since the last START
    logic [EPOCH_W-1:0] staged_epoch;
    entry_t             head;
    entry_t             tail;
  } channel_record_t;

  // Command as stored, without its channel
  typedef struct packed {
    logic [31:0]          payload_high;
    logic [31:0]          payload_low;
    logic [EPOCH_W-1:0]   epoch;
    logic [CMD_TAG_W-1:0] tag;
    logic [3:0]           argument;
    command_e             opcode;
  } entry_word_t;

  typedef struct packed {
    logic [31:0]          payload_high;
    logic [31:0]          payload_low;
    logic [EPOCH_W-1:0]   epoch;
    logic [CMD_TAG_W-1:0] tag;
    logic [3:0]           opcode;
    command_status_e      status;
    logic [CHANNEL_W-1:0] channel;
    logic [BAND_W-1:0]    band;
  } status_record_t;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_PUSH_ACCEPT,
    ST_PUSH_LOOKUP,
    ST_PUSH_COMPARE,
    ST_PUSH_DECIDE,
    ST_PUSH_APPLY,
    ST_STAGE_ACCEPT,
    ST_CHANNEL_READ,
    ST_CHANNEL_LOAD,
    ST_POP_READ,
    ST_POP_EMIT,
    ST_WALK_READ,
    ST_WALK_COMPARE,
    ST_WALK_EVAL,
    ST_PRESENT_READ,
    ST_PRESENT_LOAD,
    ST_FINISH,
    ST_STAGE_OUT
  } state_e;

  typedef enum logic [1:0] {
    OP_STAGE,
    OP_PRESENT,
    OP_RESULT
  } operation_e;

  typedef enum logic [1:0] {
    POP_ONE,
    POP_STAGED,
    POP_ALL
  } pop_mode_e;

  typedef enum logic [1:0] {
    TURN_STAGE,
    TURN_PUSH,
    TURN_PRESENT
  } turn_e;

  // ==========================================================================
  // Entry checks
  // ==========================================================================

  function automatic logic tap_out_of_range(input logic [TAP_OFFSET_W-1:0] offset);
    return $signed(offset) < TAP_LOW || $signed(offset) > TAP_HIGH;
  endfunction

  function automatic logic field_error(
      input command_e opcode, input logic [3:0] argument, input logic [31:0] payload_high,
      input logic [31:0] payload_low, input logic [BAND_W-1:0] band);
    logic [31:0] rate_max;
    logic        taps_bad;
    rate_max = (band == BAND_G1) ? CODE_RATE_MAX_G1 : CODE_RATE_MAX;
    taps_bad = tap_out_of_range(payload_low[15:0]) || tap_out_of_range(payload_low[31:16]) ||
        tap_out_of_range(payload_high[15:0]) || tap_out_of_range(payload_high[31:16]);
    case (opcode)
      CMD_START, CMD_STOP, CMD_CARRIER, CMD_SLEW: return argument != '0;
      CMD_CODE_RATE: return argument != '0 || payload_low > rate_max;
      CMD_TAP_OFFSETS: return argument != '0 || taps_bad;
      CMD_LOOP_MODE: return argument > LOOP_MODE_LAST;
      CMD_BANDWIDTH: return argument != '0 || payload_low[7:0] > BANDWIDTH_LAST;
      default: return 1'b1;
    endcase
  endfunction

  // Last pushed of a type wins, so fields are overwritten in list order
  function automatic chan_update_t merge_command(
      input chan_update_t update, input command_e opcode, input logic [1:0] mode,
      input logic [31:0] payload_high, input logic [31:0] payload_low);
    chan_update_t merged = update;
    case (opcode)
      CMD_STOP: merged.stop = 1'b1;
      CMD_CODE_RATE: begin
        merged.code_rate_valid = 1'b1;
        merged.code_rate       = payload_low;
      end
      CMD_CARRIER: begin
        merged.carrier_rate_valid = 1'b1;
        merged.carrier_rate       = payload_low;
      end
      CMD_SLEW: begin
        merged.slew_valid = 1'b1;
        merged.slew_value = payload_low;
      end
      CMD_TAP_OFFSETS: begin
        merged.taps_valid  = 1'b1;
        merged.tap_offsets = {payload_high, payload_low};
      end
      CMD_LOOP_MODE: begin
        merged.loop_mode_valid = 1'b1;
        merged.loop_mode       = loop_mode_e'(mode);
      end
      CMD_BANDWIDTH: begin
        merged.bandwidth_valid = 1'b1;
        merged.bandwidth       = payload_low[7:0];
      end
      default:  ;
    endcase
    return merged;
  endfunction

  // ==========================================================================
  // Sequencer state
  // ==========================================================================

  state_e                             state_q;
  operation_e                         operation_q;
  pop_mode_e                          pop_mode_q;
  command_status_e                    pop_status_q;
  turn_e                              turn_q;
  channel_index_t                     channel_q;
  logic            [      BAND_W-1:0] band_q;
  entry_word_t                        command_q;
  logic            [   CHANNEL_W-1:0] command_channel_q;
  stage_request_e                     request_q;
  logic            [     EPOCH_W-1:0] request_epoch_q;
  logic            [     EPOCH_W-1:0] target_q;
  logic                               start_ok_q;
  logic                               request_in_range_q;
  channel_record_t                    list_q;
  logic                               list_nonempty_q;
  logic                               channel_busy_q;
  logic                               channel_active_q;
  logic                               channel_known_q;
  entry_t                             walk_q;
  logic                               walk_end_q;
  logic                               entry_before_q;
  logic                               entry_at_q;
  chan_update_t                       update_q;

  // Push checks
  logic                               full_q;
  logic                               bad_channel_q;
  logic                               bad_field_q;
  logic                               below_last_q;
  logic                               not_after_staged_q;
  logic                               push_is_start_q;
  logic                               push_record_q;
  logic                               push_queue_q;
  logic                               push_accept_q;
  command_status_e                    push_status_q;

  // Port registers
  logic                               push_ready_q;
  logic                               request_ready_q;
  logic                               rsp_valid_q;
  logic                               rsp_refused_q;
  logic                               stage_valid_q;
  logic                               start_valid_q;
  channel_index_t                     start_channel_q;
  logic            [     INDEX_W-1:0] start_sample_q;
  logic            [     EPOCH_W-1:0] start_epoch_q;
  logic            [COUNT_HALF_W-1:0] refused_low_q;
  logic            [COUNT_HALF_W-1:0] refused_high_q;

  // ==========================================================================
  // Storage
  // ==========================================================================

  logic                               entry_en;
  logic                               entry_we;
  entry_t                             entry_addr;
  entry_word_t                        entry_wdata;
  entry_word_t                        entry_rdata;

  logic                               channel_rd_en;
  channel_index_t                     channel_rd_addr;
  channel_record_t                    channel_rd_data;
  logic                               channel_wr_en;
  channel_record_t                    channel_wr_data;

  // Command words
  kg_ram_sp #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(entry_word_t))
  ) entry_ram (
      .clk  (clk),
      .en   (entry_en),
      .we   (entry_we),
      .addr (entry_addr),
      .wdata(entry_wdata),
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
  entry_t               walk_next;
  entry_t               free_head;
  logic   [LEVEL_W-1:0] used;

  kg_cmdq_links #(
      .ENTRIES(ENTRIES)
  ) links (
      .clk          (clk),
      .rst_n        (rst_n),
      .take         (entry_take),
      .append       (list_nonempty_q),
      .append_tail  (list_q.tail),
      .release_entry(entry_release),
      .release_index(release_index),
      .mark         (entry_mark),
      .mark_index   (walk_q),
      .head_index   (list_q.head),
      .head_next    (head_next),
      .head_staged  (head_staged),
      .walk_index   (walk_q),
      .walk_next    (walk_next),
      .free_head    (free_head),
      .used         (used)
  );

  // Channel flags
  logic [NUM_CHANNELS-1:0] busy_q;  // START queued or channel active
  logic [NUM_CHANNELS-1:0] active_q;
  logic [NUM_CHANNELS-1:0] staged_known_q;  // staged_epoch of the record is valid
  logic [NUM_CHANNELS-1:0] nonempty_q;

  typedef struct packed {
    logic set_busy;
    logic clear_busy;
    logic set_active;
    logic clear_active;
    logic set_known;
    logic clear_known;
    logic write_nonempty;
    logic nonempty;
  } flag_update_t;

  flag_update_t                                      flag_update;
  logic                                              flag_write;
  flag_update_t                                      flag_update_q;
  logic                                              flag_write_q;
  channel_index_t                                    flag_channel_q;

  // ==========================================================================
  // Start bookkeeping
  // ==========================================================================

  // STARTs in push order. A channel holds at most one START, so the FIFO
  // never fills.
  logic                                              start_push;
  logic                                              start_pop;
  channel_index_t                                    start_pending_channel;
  logic           [      $clog2(NUM_CHANNELS+1)-1:0] start_count;
  logic           [$clog2(STARTS_OUTSTANDING+1)-1:0] presented_count;
  logic           [$clog2(STARTS_OUTSTANDING+1)-1:0] result_count;

  // The sequencer decides on the registered counts, because the FIFO flags
  // carry the reset, which reaches the whole block late. The start and result
  // FIFOs cannot fill by construction, so their full flags are left to the
  // checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                              start_pending;
  logic                                              start_fifo_ready;
  logic                                              presented_valid;
  logic                                              presented_ready;
  logic                                              result_ready;
  logic                                              result_valid;
  logic                                              emit_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  kg_fifo #(
      .WIDTH(CHANNEL_ADDR_W),
      .DEPTH(NUM_CHANNELS)
  ) start_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(start_push),
      .wr_ready(start_fifo_ready),
      .wr_data (channel_q),
      .rd_valid(start_pending),
      .rd_ready(start_pop),
      .rd_data (start_pending_channel),
      .count   (start_count)
  );

  // Presented STARTs awaiting start_done, and their results
  logic           start_accepted;
  channel_index_t presented_channel;
  logic           result_ok;
  logic           result_pop;

  assign start_accepted = start_valid_q && stage.start_ready;

  kg_fifo #(
      .WIDTH(CHANNEL_ADDR_W),
      .DEPTH(STARTS_OUTSTANDING)
  ) presented_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(start_accepted),
      .wr_ready(presented_ready),
      .wr_data (start_channel_q),
      .rd_valid(presented_valid),
      .rd_ready(result_pop),
      .rd_data (presented_channel),
      .count   (presented_count)
  );

  kg_fifo #(
      .WIDTH(1),
      .DEPTH(STARTS_OUTSTANDING)
  ) result_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(stage.start_done),
      .wr_ready(result_ready),
      .wr_data (stage.start_ok),
      .rd_valid(result_valid),
      .rd_ready(result_pop),
      .rd_data (result_ok),
      .count   (result_count)
  );

  // ==========================================================================
  // Status records
  // ==========================================================================

  logic                                        emit_valid;
  logic                                        emit_room;
  status_record_t                              emit_record;
  status_record_t                              out_record;
  logic           [$clog2(RECORD_SLOTS+1)-1:0] record_count;

  kg_fifo #(
      .WIDTH($bits(status_record_t)),
      .DEPTH(RECORD_SLOTS)
  ) record_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(emit_valid),
      .wr_ready(emit_ready),
      .wr_data (emit_record),
      .rd_valid(records.valid),
      .rd_ready(records.ready),
      .rd_data (out_record),
      .count   (record_count)
  );

  always_comb begin
    records.data          = '0;
    records.data[3:0]     = REC_COMMAND;
    records.data[5:4]     = out_record.band;
    records.data[12:6]    = out_record.channel;
    records.data[19:16]   = out_record.status;
    records.data[27:24]   = out_record.opcode;
    records.data[39:32]   = out_record.tag;
    records.data[95:64]   = out_record.epoch;
    records.data[127:96]  = out_record.payload_low;
    records.data[159:128] = out_record.payload_high;
  end

  // ==========================================================================
  // Push outcome
  // ==========================================================================

  logic            outcome_record;
  logic            outcome_queue;
  logic            outcome_accept;
  command_status_e outcome_status;

  // Checked in the order of the entry-check table, after the full test
  always_comb begin
    outcome_record = 1'b0;
    outcome_queue  = 1'b0;
    outcome_accept = 1'b0;
    outcome_status = STATUS_APPLIED;
    if (full_q) begin
      outcome_status = STATUS_QUEUE_FULL;
    end else if (bad_channel_q) begin
      outcome_record = 1'b1;
      outcome_status = STATUS_BAD_CHANNEL;
    end else if (bad_field_q) begin
      outcome_record = 1'b1;
      outcome_status = STATUS_BAD_FIELD;
    end else if (push_is_start_q) begin
      if (channel_busy_q) begin
        outcome_record = 1'b1;
        outcome_status = STATUS_NOT_IDLE;
      end else begin
        outcome_queue  = 1'b1;
        outcome_accept = 1'b1;
      end
    end else if (!channel_busy_q || below_last_q) begin
      outcome_record = 1'b1;
      outcome_status = STATUS_OUT_OF_ORDER;
    end else if (channel_known_q && not_after_staged_q) begin
      outcome_record = 1'b1;
      outcome_accept = 1'b1;
      outcome_status = STATUS_LATE;
    end else begin
      outcome_queue  = 1'b1;
      outcome_accept = 1'b1;
    end
  end

  // ==========================================================================
  // Sequencer controls
  // ==========================================================================

  logic  result_waiting;
  logic  want_stage;
  logic  want_push;
  logic  want_present;
  turn_e grant;
  logic  grant_valid;
  logic  pop_more;
  logic  push_go;
  logic  emit_go;
  logic  finish_go;
  logic  finish_write;

  assign result_waiting = result_count != '0 || stage.start_done;
  assign want_stage = stage.req_valid;
  assign want_push = command.req_valid;
  assign want_present = start_count != '0 && !start_valid_q && presented_count != ($clog2(
      STARTS_OUTSTANDING + 1
  ))'(STARTS_OUTSTANDING);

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

  assign pop_more = list_nonempty_q && (pop_mode_q != POP_STAGED || head_staged);
  assign emit_room = record_count != ($clog2(RECORD_SLOTS + 1))'(RECORD_SLOTS);
  assign push_go = !push_record_q || emit_room;
  assign emit_go = emit_room;
  assign finish_go = operation_q != OP_STAGE || record_count == '0;
  assign finish_write = state_q == ST_FINISH && finish_go &&
      (operation_q == OP_RESULT || channel_active_q);

  assign start_push = state_q == ST_PUSH_APPLY && push_queue_q && push_is_start_q;
  assign start_pop = state_q == ST_IDLE && !result_waiting && grant_valid && grant == TURN_PRESENT;
  assign result_pop = state_q == ST_IDLE && result_count != '0;

  // Free list
  assign entry_take = state_q == ST_PUSH_APPLY && push_queue_q;

  always_comb begin
    entry_release = 1'b0;
    release_index = list_q.head;
    if (state_q == ST_POP_EMIT && emit_go) begin
      entry_release = 1'b1;
    end
    if (state_q == ST_WALK_EVAL && entry_before_q && emit_go) begin
      entry_release = 1'b1;
    end
  end

  assign entry_mark  = state_q == ST_WALK_EVAL && !entry_before_q && entry_at_q;

  // Entry RAM port
  assign entry_wdata = command_q;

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

  always_comb begin
    channel_wr_en   = 1'b0;
    channel_wr_data = list_q;
    if (state_q == ST_PUSH_APPLY && push_go && push_accept_q) begin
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
        flag_update.clear_busy   = 1'b1;
        flag_update.clear_active = 1'b1;
        flag_update.clear_known  = 1'b1;
      end else begin
        flag_update.set_known = 1'b1;
      end
    end
  end

  // Record source
  always_comb begin
    emit_valid               = 1'b0;
    emit_record.payload_high = entry_rdata.payload_high;
    emit_record.payload_low  = entry_rdata.payload_low;
    emit_record.epoch        = entry_rdata.epoch;
    emit_record.tag          = entry_rdata.tag;
    emit_record.opcode       = entry_rdata.opcode;
    emit_record.status       = pop_status_q;
    emit_record.channel      = CHANNEL_W'(channel_q);
    emit_record.band         = (band_q == 2'd3) ? '0 : band_q;
    unique case (state_q)
      ST_PUSH_APPLY: begin
        emit_valid               = push_record_q;
        emit_record.payload_high = command_q.payload_high;
        emit_record.payload_low  = command_q.payload_low;
        emit_record.epoch        = command_q.epoch;
        emit_record.tag          = command_q.tag;
        emit_record.opcode       = command_q.opcode;
        emit_record.status       = push_status_q;
        if (bad_channel_q) begin
          emit_record.channel = '0;
          emit_record.band    = '0;
        end
      end
      ST_POP_EMIT: emit_valid = 1'b1;
      ST_WALK_EVAL: begin
        emit_valid         = entry_before_q;
        emit_record.status = STATUS_LATE;
      end
      default:     ;
    endcase
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  // Operations run one at a time. A push is answered six cycles after its
  // grant. A stage write follows its grant by at most seven cycles, plus two
  // for each command reported APPLIED or STOPPED and three for each command
  // the walk visits, while the record sink takes a record a cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q         <= ST_IDLE;
      operation_q     <= OP_STAGE;
      turn_q          <= TURN_STAGE;
      push_ready_q    <= 1'b0;
      request_ready_q <= 1'b0;
      rsp_valid_q     <= 1'b0;
      rsp_refused_q   <= 1'b0;
      stage_valid_q   <= 1'b0;
      start_valid_q   <= 1'b0;
      refused_low_q   <= '0;
      refused_high_q  <= '0;
      walk_end_q      <= 1'b0;
      list_nonempty_q <= 1'b0;
      start_ok_q      <= 1'b0;
    end else begin
      rsp_valid_q <= 1'b0;

      if (start_accepted) begin
        start_valid_q <= 1'b0;
      end

      unique case (state_q)

        // Choice
        ST_IDLE: begin
          if (result_waiting) begin
            if (result_count != '0) begin
              operation_q <= OP_RESULT;
              channel_q   <= presented_channel;
              start_ok_q  <= result_ok;
              state_q     <= ST_CHANNEL_READ;
            end
          end else if (grant_valid) begin
            turn_q <= (grant == TURN_PRESENT) ? TURN_STAGE : turn_e'(grant + 2'd1);
            unique case (grant)
              TURN_STAGE: begin
                request_ready_q <= 1'b1;
                state_q         <= ST_STAGE_ACCEPT;
              end
              TURN_PUSH: begin
                push_ready_q <= 1'b1;
                state_q      <= ST_PUSH_ACCEPT;
              end
              default: begin
                operation_q <= OP_PRESENT;
                channel_q   <= start_pending_channel;
                state_q     <= ST_CHANNEL_READ;
              end
            endcase
          end
        end

        // Push
        ST_PUSH_ACCEPT: begin
          push_ready_q <= 1'b0;
          command_q <= '{
              payload_high: command.req_command.payload_high,
              payload_low: command.req_command.payload_low,
              epoch: command.req_command.epoch,
              tag: command.req_command.tag,
              argument: command.req_command.argument,
              opcode: command.req_command.opcode
          };
          command_channel_q <= command.req_command.channel;
          channel_q <= channel_index_t'(command.req_command.channel);
          state_q <= ST_PUSH_LOOKUP;
        end

        ST_PUSH_LOOKUP: begin
          channel_busy_q <= busy_q[channel_q];
          channel_known_q <= staged_known_q[channel_q];
          list_nonempty_q <= nonempty_q[channel_q];
          band_q <= channel_band[channel_q];
          full_q <= used == FULL_LEVEL;
          bad_channel_q <= {1'b0, command_channel_q} >= CHANNEL_LIMIT;
          push_is_start_q <= command_q.opcode == CMD_START;
          bad_field_q <= field_error(
              command_q.opcode,
              command_q.argument,
              command_q.payload_high,
              command_q.payload_low,
              channel_band[channel_q]
          );
          state_q <= ST_PUSH_COMPARE;
        end

        ST_PUSH_COMPARE: begin
          list_q             <= channel_rd_data;
          below_last_q       <= command_q.epoch < channel_rd_data.last_epoch;
          not_after_staged_q <= command_q.epoch <= channel_rd_data.staged_epoch;
          state_q            <= ST_PUSH_DECIDE;
        end

        ST_PUSH_DECIDE: begin
          push_record_q <= outcome_record;
          push_queue_q  <= outcome_queue;
          push_accept_q <= outcome_accept;
          push_status_q <= outcome_status;
          state_q       <= ST_PUSH_APPLY;
        end

        ST_PUSH_APPLY: begin
          if (push_go) begin
            rsp_valid_q   <= 1'b1;
            rsp_refused_q <= full_q;
            if (full_q) begin
              refused_low_q <= refused_low_q + 1'b1;
              if (&refused_low_q) begin
                refused_high_q <= refused_high_q + 1'b1;
              end
            end
            state_q <= ST_IDLE;
          end
        end

        // Stage request
        ST_STAGE_ACCEPT: begin
          request_ready_q    <= 1'b0;
          operation_q        <= OP_STAGE;
          request_q          <= stage.req_kind;
          request_epoch_q    <= stage.req_epoch;
          channel_q          <= channel_index_t'(stage.req_channel);
          request_in_range_q <= {1'b0, stage.req_channel} < CHANNEL_LIMIT;
          state_q            <= ST_CHANNEL_READ;
        end

        // Channel record for a stage request, a presentation or a result
        ST_CHANNEL_READ: begin
          channel_busy_q <= busy_q[channel_q];
          channel_active_q <= active_q[channel_q] &&
              (operation_q != OP_STAGE || request_in_range_q);
          list_nonempty_q <= nonempty_q[channel_q];
          band_q <= channel_band[channel_q];
          target_q <= (request_q == STAGE_APPLIED) ? request_epoch_q + 1'b1 : request_epoch_q;
          update_q <= '0;
          state_q <= ST_CHANNEL_LOAD;
        end

        ST_CHANNEL_LOAD: begin
          list_q     <= channel_rd_data;
          walk_q     <= channel_rd_data.head;
          walk_end_q <= 1'b0;
          unique case (operation_q)
            OP_PRESENT: state_q <= ST_PRESENT_READ;
            OP_RESULT: begin
              pop_mode_q   <= POP_ONE;
              pop_status_q <= start_ok_q ? STATUS_APPLIED : STATUS_BAD_FIELD;
              state_q      <= ST_POP_READ;
            end
            default: begin
              if (channel_active_q && (request_q == STAGE_NEXT || request_q == STAGE_APPLIED)) begin
                update_q.valid <= 1'b1;
                update_q.epoch <= target_q;
              end
              if (!channel_active_q) begin
                state_q <= ST_FINISH;
              end else begin
                unique case (request_q)
                  STAGE_NEXT: state_q <= ST_WALK_READ;
                  STAGE_RETIRE: begin
                    pop_mode_q   <= POP_ALL;
                    pop_status_q <= STATUS_STOPPED;
                    state_q      <= ST_POP_READ;
                  end
                  default: begin
                    pop_mode_q   <= POP_STAGED;
                    pop_status_q <= STATUS_APPLIED;
                    state_q      <= ST_POP_READ;
                  end
                endcase
              end
            end
          endcase
        end

        // Release from the head with a status record
        ST_POP_READ: begin
          if (pop_more) begin
            state_q <= ST_POP_EMIT;
          end else if (operation_q == OP_STAGE && request_q == STAGE_APPLIED) begin
            walk_q  <= list_q.head;
            state_q <= ST_WALK_READ;
          end else begin
            state_q <= ST_FINISH;
          end
        end

        ST_POP_EMIT: begin
          if (emit_go) begin
            if (list_q.head == list_q.tail) begin
              list_nonempty_q <= 1'b0;
            end else begin
              list_q.head <= head_next;
            end
            state_q <= ST_POP_READ;
            if (pop_mode_q == POP_ONE) begin
              if (start_ok_q) begin
                state_q <= ST_FINISH;
              end else begin
                pop_mode_q   <= POP_ALL;
                pop_status_q <= STATUS_STOPPED;
              end
            end
          end
        end

        // Stage walk: LATE commands lead the list, then those of the target
        ST_WALK_READ: begin
          if (!list_nonempty_q || walk_end_q) begin
            state_q <= ST_FINISH;
          end else begin
            state_q <= ST_WALK_COMPARE;
          end
        end

        ST_WALK_COMPARE: begin
          entry_before_q <= entry_rdata.epoch < target_q;
          entry_at_q     <= entry_rdata.epoch == target_q;
          state_q        <= ST_WALK_EVAL;
        end

        ST_WALK_EVAL: begin
          if (entry_before_q) begin
            if (emit_go) begin
              if (list_q.head == list_q.tail) begin
                list_nonempty_q <= 1'b0;
              end else begin
                list_q.head <= head_next;
                walk_q      <= head_next;
              end
              state_q <= ST_WALK_READ;
            end
          end else if (entry_at_q) begin
            update_q <= merge_command(
                update_q,
                entry_rdata.opcode,
                entry_rdata.argument[1:0],
                entry_rdata.payload_high,
                entry_rdata.payload_low
            );
            if (walk_q == list_q.tail) begin
              walk_end_q <= 1'b1;
            end else begin
              walk_q <= walk_next;
            end
            state_q <= ST_WALK_READ;
          end else begin
            walk_end_q <= 1'b1;
            state_q    <= ST_WALK_READ;
          end
        end

        // START presentation
        ST_PRESENT_READ: begin
          state_q <= ST_PRESENT_LOAD;
        end

        ST_PRESENT_LOAD: begin
          start_valid_q   <= 1'b1;
          start_channel_q <= channel_q;
          start_sample_q  <= {entry_rdata.payload_high, entry_rdata.payload_low};
          start_epoch_q   <= entry_rdata.epoch;
          state_q         <= ST_IDLE;
        end

        // Write back, then answer a stage request
        ST_FINISH: begin
          if (finish_go) begin
            if (operation_q == OP_STAGE) begin
              stage_valid_q <= 1'b1;
              state_q       <= ST_STAGE_OUT;
            end else begin
              state_q <= ST_IDLE;
            end
          end
        end

        ST_STAGE_OUT: begin
          if (stage.stage_ready) begin
            stage_valid_q <= 1'b0;
            state_q       <= ST_IDLE;
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Channel flags
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flag_write_q <= 1'b0;
    end else begin
      flag_write_q <= flag_write;
    end
  end

  always_ff @(posedge clk) begin
    if (flag_write) begin
      flag_update_q  <= flag_update;
      flag_channel_q <= channel_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q         <= '0;
      active_q       <= '0;
      staged_known_q <= '0;
      nonempty_q     <= '0;
    end else if (flag_write_q) begin
      if (flag_update_q.set_busy) busy_q[flag_channel_q] <= 1'b1;
      if (flag_update_q.clear_busy) busy_q[flag_channel_q] <= 1'b0;
      if (flag_update_q.set_active) active_q[flag_channel_q] <= 1'b1;
      if (flag_update_q.clear_active) active_q[flag_channel_q] <= 1'b0;
      if (flag_update_q.set_known) staged_known_q[flag_channel_q] <= 1'b1;
      if (flag_update_q.clear_known) staged_known_q[flag_channel_q] <= 1'b0;
      if (flag_update_q.write_nonempty) nonempty_q[flag_channel_q] <= flag_update_q.nonempty;
    end
  end

  // ==========================================================================
  // Ports
  // ==========================================================================

  // Gated so that nothing is taken or answered in the first reset cycle
  assign command.req_ready   = rst_n && push_ready_q;
  assign command.rsp_valid   = rst_n && rsp_valid_q;
  assign command.rsp_refused = rsp_refused_q;

  assign stage.req_ready     = rst_n && request_ready_q;
  assign stage.stage_valid   = rst_n && stage_valid_q;
  assign stage.stage_channel = CHANNEL_W'(channel_q);
  assign stage.stage_update  = update_q;
  assign stage.start_valid   = rst_n && start_valid_q;
  assign stage.start_channel = CHANNEL_W'(start_channel_q);
  assign stage.start_sample  = start_sample_q;
  assign stage.start_epoch   = start_epoch_q;

  assign level               = used;
  assign refused             = {refused_high_q, refused_low_q};

endmodule
