// ============================================================================
// kg_loop.sv : loop engine on the dump path
// ============================================================================

module kg_loop
  import kg_pkg::*;
  import kg_loop_pkg::*;
#(
    parameter int NUM_CHANNELS = 128
) (
    input logic clk,
    input logic rst_n,

    kg_if_dump.sink       dumps,
    kg_if_record.source   ring,
    kg_if_loop_stage.loop stage,

    input logic                      cfg_valid,
    input logic      [CHANNEL_W-1:0] cfg_channel,
    input loop_cfg_t                 cfg,

    input logic [BANDWIDTH_ENTRIES-1:0][BANDWIDTH_WORDS-1:0][31:0] bandwidth_table,

    input  logic         [CHANNEL_W-1:0] status_channel,
    output loop_status_t                 status
);

  localparam int CH_W = $clog2(NUM_CHANNELS);
  localparam int READ_CYCLE = DISC_LATENCY - 2;
  localparam int FLAG_BIT = 16 + FLAG_PHASE_LOCK;

  if (NUM_CHANNELS < 2 || NUM_CHANNELS > CHANNELS_MAX) begin : gen_channel_check
    $error("kg_loop: NUM_CHANNELS must be 2 to %0d", CHANNELS_MAX);
  end

  // ==========================================================================
  // Clears
  // ==========================================================================

  // The per-channel status and window counts clear from registered copies
  // of the reset, a cycle after the control flops. The status port can show
  // old values in the first cycle after a one-cycle reset, which no
  // register read reaches that early.
  localparam int STATUS_GROUPS = 8;
  localparam int WINDOW_GROUPS = 4;

  logic [STATUS_GROUPS+WINDOW_GROUPS-1:0] clear_q;

  kg_clear_tree #(
      .COPIES(STATUS_GROUPS + WINDOW_GROUPS)
  ) clear_tree_inst (
      .clk    (clk),
      .clear  (!rst_n),
      .clear_q(clear_q)
  );

  // ==========================================================================
  // Intake
  // ==========================================================================

  logic            [NUM_CHANNELS-1:0] lock_q;
  logic            [NUM_CHANNELS-1:0] lock_next;
  logic            [       SLOTS-1:0] used_q;
  logic            [      SLOT_W-1:0] alloc_q;
  logic            [             4:0] gap_q;
  logic            [        CH_W-1:0] in_channel;
  logic                               accept;
  logic                               looked_up_valid_q;
  logic            [        CH_W-1:0] looked_up_q;
  logic                               looked_up_locked_q;
  logic                               any_locked_q;
  logic                               locked;

  dump_record_t                       in_dump;
  command_record_t                    in_command;

  assign in_dump = dump_record_t'(dumps.data);
  assign in_command = command_record_t'(dumps.data);
  assign in_channel = CH_W'(in_dump.header.channel);

  // The lock of the channel at the port is looked up a cycle ahead, so
  // that ready does not wait on a 128-way select of the port's own data.
  // The lookup holds for a record at the port whose channel was there in
  // the cycle before, and otherwise the record is held back while any
  // channel is locked.
  assign locked = (looked_up_valid_q && in_channel == looked_up_q) ? looked_up_locked_q :
      any_locked_q;
  assign dumps.ready = rst_n && (gap_q == 5'(ACCEPT_INTERVAL - 1)) && !used_q[alloc_q] && !locked;
  assign accept = dumps.valid && dumps.ready;

  // Window position at intake
  // The dump count of each channel's C/N0 window is kept here as well as in
  // the loop state, so that a dump that will close a window is known soon
  // after it is taken. It mirrors the state: a START clears it and every
  // dump counts, wrapping to zero at the close. Counts and locks are
  // updated a cycle after the intake, which the 32-cycle spacing allows.
  localparam int WINDOW_COUNT_W = $clog2(WINDOW_DUMPS);

  logic     [NUM_CHANNELS-1:0][WINDOW_COUNT_W-1:0] window_dumps_q;
  loop_op_e                                        in_op;
  logic                                            taken_q;
  loop_op_e                                        taken_op_q;
  logic     [        CH_W-1:0]                     taken_channel_q;
  logic                                            taken_closing;

  assign in_op = record_op(in_dump.header.kind, in_command.status, in_command.opcode);
  assign taken_closing = taken_q && (taken_op_q == OP_DUMP) &&
      (window_dumps_q[taken_channel_q] == WINDOW_COUNT_W'(WINDOW_DUMPS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
    end else begin
      taken_q <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      taken_op_q      <= in_op;
      taken_channel_q <= in_channel;
    end
  end

  always_ff @(posedge clk) begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (clear_q[STATUS_GROUPS+channel%WINDOW_GROUPS]) begin
        window_dumps_q[channel] <= '0;
      end else if (taken_q && CH_W'(channel) == taken_channel_q) begin
        if (taken_op_q == OP_START) begin
          window_dumps_q[channel] <= '0;
        end else if (taken_op_q == OP_DUMP) begin
          window_dumps_q[channel] <= window_dumps_q[channel] + 1'b1;
        end
      end
    end
  end

  // Records are taken at most once every 32 cycles, which keeps every
  // shared unit below to one record at a time.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_q   <= 5'(ACCEPT_INTERVAL - 1);
      alloc_q <= '0;
    end else if (accept) begin
      gap_q   <= '0;
      alloc_q <= alloc_q + 1'b1;
    end else if (gap_q != 5'(ACCEPT_INTERVAL - 1)) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  // ==========================================================================
  // Record slots
  // ==========================================================================

  logic         [SLOTS-1:0][RECORD_W-1:0] slot_record_q;
  dump_side_t   [SLOTS-1:0]               slot_side_q;
  logic         [SLOTS-1:0]               slot_done_q;
  logic         [SLOTS-1:0]               slot_flag_q;
  logic         [SLOTS-1:0]               slot_stage_q;
  logic         [SLOTS-1:0]               record_pending_q;
  logic         [SLOTS-1:0]               stage_pending_q;
  chan_update_t [SLOTS-1:0]               slot_update_q;
  logic         [SLOTS-1:0][    CH_W-1:0] slot_channel_q;

  // The free slot next in turn follows the port until a record is taken
  // into it, which keeps the port's valid out of the slot enables.
  always_ff @(posedge clk) begin
    if (!used_q[alloc_q]) begin
      slot_record_q[alloc_q]  <= dumps.data;
      slot_side_q[alloc_q]    <= dumps.side;
      slot_channel_q[alloc_q] <= in_channel;
    end
  end

  // ==========================================================================
  // Discriminators
  // ==========================================================================

  logic        [       TAPS-1:0][1:0][ACC_W-1:0] in_sums;
  logic signed [    PHASE_W-1:0]                 disc_phase;
  logic        [MAGNITUDE_W-1:0]                 disc_prompt;
  logic        [MAGNITUDE_W-1:0]                 disc_very_early;
  logic        [MAGNITUDE_W-1:0]                 disc_very_late;
  logic signed [           15:0]                 disc_early_late;

  assign in_sums = in_dump.sums;

  kg_loop_discriminator discriminator_inst (
      .clk                 (clk),
      .rst_n               (rst_n),
      .start               (accept),
      .sums                (in_sums),
      .phase               (disc_phase),
      .magnitude_prompt    (disc_prompt),
      .magnitude_very_early(disc_very_early),
      .magnitude_very_late (disc_very_late),
      .early_late          (disc_early_late)
  );

  // ==========================================================================
  // Job: loop state, configuration and coefficients of one record
  // ==========================================================================

  logic [DISC_LATENCY-1:0]             pending_q;
  logic [DISC_LATENCY-1:0][SLOT_W-1:0] pending_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= {pending_q[DISC_LATENCY-2:0], accept};
    end
  end

  always_ff @(posedge clk) begin
    pending_slot_q <= {pending_slot_q[DISC_LATENCY-2:0], alloc_q};
  end

  logic                       read_valid;
  logic         [ SLOT_W-1:0] read_slot;
  logic         [   CH_W-1:0] read_channel;
  logic                       job_valid_q;
  logic         [ SLOT_W-1:0] job_slot_q;
  logic         [ SLOT_W-1:0] read_slot_q;
  loop_status_t               read_status_q;
  loop_state_t                state_rdata;
  loop_cfg_t                  cfg_rdata;
  loop_job_t                  job_q;
  logic signed  [PHASE_W-1:0] job_phase_q;

  assign read_valid   = pending_q[READ_CYCLE-1];
  assign read_slot    = pending_slot_q[READ_CYCLE-1];
  assign read_channel = slot_channel_q[read_slot];

  loop_status_t [NUM_CHANNELS-1:0] status_q;

  always_ff @(posedge clk) begin
    if (read_valid) begin
      read_status_q <= status_q[read_channel];
      read_slot_q   <= read_slot;
    end
  end

  // Loop state and kept configuration
  logic                   state_write;
  logic        [CH_W-1:0] state_write_channel;
  loop_state_t            state_wdata;

  kg_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH($bits(loop_state_t))
  ) state_ram_inst (
      .clk    (clk),
      .wr_en  (state_write),
      .wr_addr(state_write_channel),
      .wr_data(state_wdata),
      .rd_en  (read_valid),
      .rd_addr(read_channel),
      .rd_data(state_rdata)
  );

  kg_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH($bits(loop_cfg_t))
  ) cfg_ram_inst (
      .clk    (clk),
      .wr_en  (cfg_valid && rst_n),
      .wr_addr(CH_W'(cfg_channel)),
      .wr_data(cfg),
      .rd_en  (read_valid),
      .rd_addr(read_channel),
      .rd_data(cfg_rdata)
  );

  // Record fields the loop acts on
  function automatic loop_op_e record_op(input record_e kind, input logic [7:0] status_code,
                                         input command_e opcode);
    case (kind)
      REC_DUMP:         return OP_DUMP;
      REC_CHANNEL_STOP: return OP_STOP;
      REC_COMMAND: begin
        if (status_code != 8'(STATUS_APPLIED)) begin
          return OP_PASS;
        end
        case (opcode)
          CMD_START:       return OP_START;
          CMD_CARRIER:     return OP_CARRIER;
          CMD_CODE_RATE:   return OP_CODE;
          CMD_TAP_OFFSETS: return OP_TAPS;
          CMD_BANDWIDTH:   return OP_BANDWIDTH;
          default:         return OP_PASS;
        endcase
      end
      default:          return OP_PASS;
    endcase
  endfunction

  logic [RECORD_W-1:0] job_record;

  assign job_record = slot_record_q[read_slot_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
    end else begin
      job_valid_q <= pending_q[READ_CYCLE];
    end
  end

  always_ff @(posedge clk) begin
    if (pending_q[READ_CYCLE]) begin
      job_slot_q <= read_slot_q;
      job_q.op <= record_op(
          record_e'(job_record[3:0]), job_record[23:16], command_e'(job_record[27:24])
      );
      job_q.mode <= slot_side_q[read_slot_q].mode;
      job_q.channel <= job_record[12:6];
      job_q.band <= job_record[5:4];
      job_q.epoch <= job_record[63:32];
      job_q.sample_count <= job_record[87:64];
      job_q.payload_low <= job_record[127:96];
      job_q.payload_high <= job_record[159:128];
      job_q.state <= state_rdata;
      job_q.cfg <= cfg_rdata;
      job_q.coef <= bandwidth_table[read_status_q.bandwidth];
      job_q.status <= read_status_q;
    end
  end

  // The discriminator results of a record arrive with its job.
  always_ff @(posedge clk) begin
    if (job_valid_q) begin
      job_phase_q <= disc_phase;
    end
  end

  // ==========================================================================
  // Filters, C/N0 and modes
  // ==========================================================================

  logic [ACC_W48-1:0] filter_frequency;
  logic [ACC_W48-1:0] filter_frequency_rate;
  logic [ACC_W48-1:0] filter_code;
  logic [       31:0] filter_carrier_rate;
  logic [       31:0] filter_code_rate;
  logic               filter_done;

  kg_loop_filter filter_inst (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (job_valid_q),
      .job           (job_q),
      .phase         (disc_phase),
      .early_late    (disc_early_late),
      .done          (filter_done),
      .frequency     (filter_frequency),
      .frequency_rate(filter_frequency_rate),
      .code          (filter_code),
      .carrier_rate  (filter_carrier_rate),
      .code_rate     (filter_code_rate)
  );

  logic [      15:0] cn0_lock_metric;
  logic              cn0_phase_lock;
  logic [       5:0] cn0_window_count;
  logic [       4:0] cn0_window_shift;
  logic [SUM2_W-1:0] cn0_sum2;
  logic [SUM4_W-1:0] cn0_sum4;
  logic              cn0_close;

  kg_loop_cn0 cn0_inst (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (job_valid_q),
      .job             (job_q),
      .phase           (disc_phase),
      .magnitude_prompt(disc_prompt),
      .lock_metric     (cn0_lock_metric),
      .phase_lock      (cn0_phase_lock),
      .window_count    (cn0_window_count),
      .window_shift    (cn0_window_shift),
      .sum2            (cn0_sum2),
      .sum4            (cn0_sum4),
      .close           (cn0_close)
  );

  logic [        7:0] mode_tong_count;
  logic               mode_detected;
  logic [        7:0] mode_early_count;
  logic [        7:0] mode_late_count;
  logic [EPOCH_W-1:0] mode_hold_epoch;
  logic               mode_hold_valid;
  logic               mode_slew_valid;
  logic [       31:0] mode_slew_value;
  logic               mode_switch;

  kg_loop_mode mode_inst (
      .clk                 (clk),
      .rst_n               (rst_n),
      .start               (job_valid_q),
      .job                 (job_q),
      .magnitude_prompt    (disc_prompt),
      .magnitude_very_early(disc_very_early),
      .magnitude_very_late (disc_very_late),
      .tong_count          (mode_tong_count),
      .detected            (mode_detected),
      .early_count         (mode_early_count),
      .late_count          (mode_late_count),
      .hold_epoch          (mode_hold_epoch),
      .hold_valid          (mode_hold_valid),
      .slew_valid          (mode_slew_valid),
      .slew_value          (mode_slew_value),
      .switch_tracking     (mode_switch)
  );

  // ==========================================================================
  // Write-back
  // ==========================================================================

  logic                     wb_state_write;
  loop_state_t              wb_state;
  loop_status_t             wb_status;
  logic                     wb_stage_write;
  chan_update_t             wb_update;
  logic                     wb_close;
  window_close_t            wb_window;
  logic          [CH_W-1:0] wb_channel;

  kg_loop_writeback writeback_inst (
      .job            (job_q),
      .phase          (job_phase_q),
      .frequency      (filter_frequency),
      .frequency_rate (filter_frequency_rate),
      .code           (filter_code),
      .carrier_rate   (filter_carrier_rate),
      .code_rate      (filter_code_rate),
      .lock_metric    (cn0_lock_metric),
      .phase_lock     (cn0_phase_lock),
      .window_count   (cn0_window_count),
      .window_shift   (cn0_window_shift),
      .sum2           (cn0_sum2),
      .sum4           (cn0_sum4),
      .close          (cn0_close),
      .tong_count     (mode_tong_count),
      .detected       (mode_detected),
      .early_count    (mode_early_count),
      .late_count     (mode_late_count),
      .hold_epoch     (mode_hold_epoch),
      .hold_valid     (mode_hold_valid),
      .slew_valid     (mode_slew_valid),
      .slew_value     (mode_slew_value),
      .switch_tracking(mode_switch),
      .state_write    (wb_state_write),
      .state          (wb_state),
      .status         (wb_status),
      .stage_write    (wb_stage_write),
      .update         (wb_update),
      .window_close   (wb_close),
      .window         (wb_window)
  );

  assign wb_channel          = CH_W'(job_q.channel);
  assign state_write         = filter_done && wb_state_write;
  assign state_write_channel = wb_channel;
  assign state_wdata         = wb_state;

  // ==========================================================================
  // C/N0 window close
  // ==========================================================================

  logic                 close_done;
  logic [CHANNEL_W-1:0] close_channel;
  logic [          7:0] close_cn0;
  logic                 close_cn0_lock;
  logic [          3:0] close_bandwidth;

  kg_loop_close close_inst (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (filter_done && wb_close),
      .window   (wb_window),
      .done     (close_done),
      .channel  (close_channel),
      .cn0      (close_cn0),
      .cn0_lock (close_cn0_lock),
      .bandwidth(close_bandwidth)
  );

  // ==========================================================================
  // Channel status and locks
  // ==========================================================================

  // Only a dump that closes a C/N0 window locks its channel, from its intake
  // until the close is done, because the close changes the bandwidth entry
  // that the next dump uses. Any other record needs no lock. The next record
  // of the channel is taken at least ACCEPT_INTERVAL cycles later and reads
  // the state READ_CYCLE cycles after its own intake, which is after this
  // record's write-back.
  if (ACCEPT_INTERVAL + READ_CYCLE <= DISC_LATENCY + FILTER_LATENCY - 1) begin : gen_order_check
    $error("kg_loop: a record could read state before the write-back of the one before");
  end

  logic [CH_W-1:0] close_index;

  assign close_index = CH_W'(close_channel);

  always_comb begin
    lock_next = lock_q;
    if (taken_closing) begin
      lock_next[taken_channel_q] = 1'b1;
    end
    if (close_done) begin
      lock_next[close_index] = 1'b0;
    end
    if (!rst_n) begin
      lock_next = '0;
    end
  end

  always_ff @(posedge clk) begin
    lock_q <= lock_next;
  end

  // Intake lookups
  // Both are taken from lock_q and the set and clear terms rather than from
  // lock_next, which gives the same values and keeps the window count select
  // out of the 128-way select.
  logic looked_up_set;
  logic looked_up_clear;
  logic taken_stays_locked;
  logic others_locked;

  assign looked_up_set      = taken_closing && taken_channel_q == in_channel;
  assign looked_up_clear    = close_done && close_index == in_channel;
  assign taken_stays_locked = taken_closing && !(close_done && close_index == taken_channel_q);

  always_comb begin
    others_locked = 1'b0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (lock_q[channel] && !(close_done && CH_W'(channel) == close_index)) begin
        others_locked = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    looked_up_valid_q  <= dumps.valid;
    looked_up_q        <= in_channel;
    looked_up_locked_q <= rst_n && (lock_q[in_channel] || looked_up_set) && !looked_up_clear;
    any_locked_q       <= rst_n && (others_locked || taken_stays_locked);
  end

  always_ff @(posedge clk) begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (clear_q[channel%STATUS_GROUPS]) begin
        status_q[channel] <= '0;
      end else if (close_done && CH_W'(channel) == close_index) begin
        status_q[channel].cn0       <= close_cn0;
        status_q[channel].cn0_lock  <= close_cn0_lock;
        status_q[channel].bandwidth <= close_bandwidth;
        if (filter_done && CH_W'(channel) == wb_channel) begin
          status_q[channel].phase_lock <= wb_status.phase_lock;
        end
      end else if (filter_done && CH_W'(channel) == wb_channel) begin
        status_q[channel] <= wb_status;
      end
    end
  end

  assign status = status_q[CH_W'(status_channel)];

  // ==========================================================================
  // Slot completion and output
  // ==========================================================================

  logic [SLOT_W-1:0] record_ptr_q;
  logic [SLOT_W-1:0] stage_ptr_q;
  logic              record_head;
  logic              stage_head;
  logic              record_leaves;
  logic              stage_leaves;

  assign record_head = slot_done_q[record_ptr_q] && record_pending_q[record_ptr_q];
  assign stage_head  = slot_done_q[stage_ptr_q] && stage_pending_q[stage_ptr_q];

  // The ring record is registered from its slot, so it is offered a cycle
  // after the slot reaches the head and no slot select drives the port. A
  // record whose ring bit is clear, and a dump that needs no stage write,
  // leave without a transfer.
  logic                ring_head_q;
  logic [RECORD_W-1:0] ring_data_q;

  assign ring.valid    = ring_head_q && slot_side_q[record_ptr_q].ring;
  assign ring.data     = ring_data_q;
  assign record_leaves = ring_head_q && (!slot_side_q[record_ptr_q].ring || ring.ready);
  assign stage.valid   = stage_head && slot_stage_q[stage_ptr_q];
  assign stage.channel = CHANNEL_W'(slot_channel_q[stage_ptr_q]);
  assign stage.update  = slot_update_q[stage_ptr_q];
  assign stage_leaves  = stage_head && (!slot_stage_q[stage_ptr_q] || stage.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_head_q <= 1'b0;
    end else begin
      ring_head_q <= record_head && !record_leaves;
    end
  end

  always_ff @(posedge clk) begin
    ring_data_q <= slot_record_q[record_ptr_q];
    if (record_e'(slot_record_q[record_ptr_q][3:0]) == REC_DUMP) begin
      ring_data_q[FLAG_BIT] <= slot_flag_q[record_ptr_q];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q           <= '0;
      slot_done_q      <= '0;
      record_pending_q <= '0;
      stage_pending_q  <= '0;
      record_ptr_q     <= '0;
      stage_ptr_q      <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (used_q[slot] && !record_pending_q[slot] && !stage_pending_q[slot]) begin
          used_q[slot] <= 1'b0;
        end
      end
      if (accept) begin
        used_q[alloc_q]           <= 1'b1;
        slot_done_q[alloc_q]      <= 1'b0;
        record_pending_q[alloc_q] <= 1'b1;
        stage_pending_q[alloc_q]  <= 1'b1;
      end
      if (filter_done) begin
        slot_done_q[job_slot_q] <= 1'b1;
      end
      if (record_leaves) begin
        record_pending_q[record_ptr_q] <= 1'b0;
        record_ptr_q                   <= record_ptr_q + 1'b1;
      end
      if (stage_leaves) begin
        stage_pending_q[stage_ptr_q] <= 1'b0;
        stage_ptr_q                  <= stage_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (filter_done) begin
      slot_flag_q[job_slot_q]   <= wb_status.phase_lock;
      slot_stage_q[job_slot_q]  <= wb_stage_write;
      slot_update_q[job_slot_q] <= wb_update;
    end
  end

endmodule
