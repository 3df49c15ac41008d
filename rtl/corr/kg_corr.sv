// ============================================================================
// kg_corr.sv : time-multiplexed correlator engine
// ============================================================================

module kg_corr
  import kg_pkg::*;
  import kg_corr_pkg::*;
#(
    parameter int NUM_LANES    = 8,
    parameter int ENGINE_INDEX = 0
) (
    input logic clk,
    input logic rst_n,

    kg_if_timebase.sink    timebase,
    kg_if_dispatch.engine  dispatch,
    kg_if_ring_read.reader ring,
    kg_if_ring_status.sink ring_status,
    kg_if_codemem.client   codemem,
    kg_if_record.source    dumps,
    kg_if_writeback.engine writeback,

    output logic busy
);

  localparam int RECORD_W = RECORD_BEATS * BEAT_W;
  localparam int RECORD_DEPTH = 2;
  localparam int RECORD_COUNT_W = $clog2(RECORD_DEPTH + 1);
  localparam logic [BLOCK_OFFSET_W-1:0] BLOCK_END = BLOCK_OFFSET_W'(BLOCK_SAMPLES);

  if (NUM_LANES != 4 && NUM_LANES != 8) begin : gen_lane_check
    $error("kg_corr: NUM_LANES must be 4 or 8");
  end

  if (ENGINE_INDEX < 0 || ENGINE_INDEX >= ENGINES_MAX) begin : gen_engine_check
    $error("kg_corr: ENGINE_INDEX out of range");
  end

  logic clear;

  assign clear = timebase.restart;

  // ==========================================================================
  // Job slots
  // ==========================================================================

  typedef enum logic [2:0] {
    SLOT_EMPTY = 3'd0,
    SLOT_PREP  = 3'd1,  // lane multiples and distance to the epoch end
    SLOT_FILL  = 3'd2,  // replica window filling
    SLOT_READY = 3'd3,
    SLOT_RUN   = 3'd4,
    SLOT_DRAIN = 3'd5,  // last pass in the pipeline
    SLOT_WRITE = 3'd6   // write-back waiting for the records ahead of it
  } slot_state_e;

  slot_state_e  [SLOTS-1:0]                    slot_state_q;
  logic                                        take_slot_q;
  logic         [SLOTS-1:0]                    prep_start_q;
  logic         [SLOTS-1:0][    CHANNEL_W-1:0] slot_channel_q;
  logic         [SLOTS-1:0][BLOCK_INDEX_W-1:0] slot_block_q;
  logic         [SLOTS-1:0][BLOCK_INDEX_W-1:0] slot_next_block_q;
  logic         [SLOTS-1:0]                    slot_start_q;
  logic         [SLOTS-1:0][      INDEX_W-1:0] slot_start_sample_q;
  chan_cfg_t    [SLOTS-1:0]                    slot_cfg_q;
  chan_state_t  [SLOTS-1:0]                    slot_context_q;
  chan_update_t [SLOTS-1:0]                    slot_update_q;
  logic         [SLOTS-1:0][      INDEX_W-1:0] slot_tic_sample_q;
  logic         [SLOTS-1:0]                    slot_tic_valid_q;
  logic                                        accept;

  assign dispatch.ready = rst_n && !clear && (slot_state_q[take_slot_q] == SLOT_EMPTY);
  assign accept         = dispatch.valid && dispatch.ready;

  always_ff @(posedge clk) begin
    if (accept) begin
      slot_channel_q[take_slot_q]      <= dispatch.channel;
      slot_block_q[take_slot_q]        <= dispatch.block;
      slot_start_q[take_slot_q]        <= dispatch.start;
      slot_start_sample_q[take_slot_q] <= dispatch.start_sample;
      slot_cfg_q[take_slot_q]          <= dispatch.cfg;
      slot_context_q[take_slot_q]      <= dispatch.state;
      slot_update_q[take_slot_q]       <= dispatch.update;
      slot_tic_sample_q[take_slot_q]   <= dispatch.tic_sample;
      slot_tic_valid_q[take_slot_q]    <= dispatch.tic_valid;
    end
  end

  // The next block index is ready long before the job can end
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_next_block_q[slot] <= slot_block_q[slot] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      take_slot_q  <= 1'b0;
      prep_start_q <= '0;
    end else begin
      prep_start_q <= '0;
      if (accept) begin
        take_slot_q               <= !take_slot_q;
        prep_start_q[take_slot_q] <= 1'b1;
      end
    end
  end

  assign busy = (slot_state_q[0] != SLOT_EMPTY) || (slot_state_q[1] != SLOT_EMPTY);

  // ==========================================================================
  // Job preparation
  // ==========================================================================

  logic  [SLOTS-1:0]                                       prep_done;
  logic  [SLOTS-1:0][              11:0]                   boundary_samples;
  mult_t [SLOTS-1:0][               1:0][       MULTS-1:0] code_mult;
  mult_t [SLOTS-1:0][               1:0][       MULTS-1:0] carrier_mult;
  logic  [SLOTS-1:0][ CODE_LENGTH_W-1:0]                   tail_chip;
  logic  [SLOTS-1:0][ CODE_LENGTH_W-1:0]                   slew_tail_chip;
  logic  [SLOTS-1:0][   SECONDARY_W-1:0]                   slew_pilot_back;
  logic  [SLOTS-1:0][   SECONDARY_W-1:0]                   slew_data_back;

  logic  [SLOTS-1:0]                                       start_update;
  logic  [SLOTS-1:0]                                       start_stop;
  logic  [SLOTS-1:0]                                       start_slew;
  logic  [SLOTS-1:0]                                       mid_update;
  logic  [SLOTS-1:0]                                       boundary_inside;
  logic  [SLOTS-1:0]                                       stop_inside;
  logic  [SLOTS-1:0]                                       tic_inside;
  logic  [SLOTS-1:0][BLOCK_OFFSET_W-1:0]                   job_first;
  logic  [SLOTS-1:0][BLOCK_OFFSET_W-1:0]                   job_end;
  logic  [SLOTS-1:0][BLOCK_OFFSET_W-1:0]                   job_boundary;
  logic  [SLOTS-1:0][BLOCK_OFFSET_W-1:0]                   job_tic;
  logic  [SLOTS-1:0]                                       boundary_inside_next;
  logic  [SLOTS-1:0]                                       stop_inside_next;
  logic  [SLOTS-1:0]                                       tic_inside_next;
  logic  [SLOTS-1:0][BLOCK_OFFSET_W-1:0]                   job_first_next;
  logic  [SLOTS-1:0][BLOCK_OFFSET_W-1:0]                   job_end_next;
  logic  [SLOTS-1:0][BLOCK_OFFSET_W-1:0]                   job_boundary_next;
  logic  [SLOTS-1:0][BLOCK_OFFSET_W-1:0]                   job_tic_next;
  logic  [SLOTS-1:0][              31:0]                   new_code_rate;
  logic  [SLOTS-1:0][              31:0]                   new_carrier_rate;
  logic  [SLOTS-1:0][   TAP_OFFSETS-1:0][TAP_OFFSET_W-1:0] new_taps;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_prep
    chan_cfg_t           cfg;
    chan_state_t         saved;
    chan_update_t        update;
    logic         [12:0] boundary_sum;
    logic                unused_fields;

    assign cfg = slot_cfg_q[slot];
    assign saved = slot_context_q[slot];
    assign update = slot_update_q[slot];

    // Loop and tracking fields belong to other units
    assign unused_fields = ^{cfg, saved, update};

    assign new_code_rate[slot] = update.code_rate_valid ? update.code_rate : saved.code_rate;
    assign new_carrier_rate[slot] = update.carrier_rate_valid ? update.carrier_rate : saved.carrier_rate;
    assign new_taps[slot] = update.taps_valid ? update.tap_offsets : saved.tap_offsets;

    // A START is an epoch boundary of its own: an update for the start
    // epoch applies at the start sample. Any other update applies at the
    // first sample of the epoch it names, the one after the current epoch.
    assign start_update[slot] = slot_start_q[slot] && update.valid && (update.epoch == saved.epoch);
    assign start_stop[slot] = start_update[slot] && update.stop;
    assign start_slew[slot] = start_update[slot] && update.slew_valid && !update.stop;
    assign mid_update[slot]   = !start_update[slot] && update.valid &&
        (update.epoch == saved.epoch + 1'b1);

    assign job_first_next[slot]       = slot_start_q[slot] ?
        BLOCK_OFFSET_W'(slot_start_sample_q[slot][BLOCK_SHIFT-1:0]) : '0;
    assign boundary_sum = 13'(job_first_next[slot]) + 13'(boundary_samples[slot]);
    assign boundary_inside_next[slot] = !start_stop[slot] && (boundary_samples[slot] != 12'hFFF) &&
        (boundary_sum <= 13'(BLOCK_SAMPLES));
    assign job_boundary_next[slot] = BLOCK_OFFSET_W'(boundary_sum);
    assign stop_inside_next[slot] = boundary_inside_next[slot] && mid_update[slot] && update.stop;
    assign job_end_next[slot]         = start_stop[slot] ? job_first_next[slot] :
        (stop_inside_next[slot] ? job_boundary_next[slot] : BLOCK_END);
    assign job_tic_next[slot] = BLOCK_OFFSET_W'(slot_tic_sample_q[slot][BLOCK_SHIFT-1:0]);
    assign tic_inside_next[slot]      = slot_tic_valid_q[slot] &&
        (slot_tic_sample_q[slot][INDEX_W-1:BLOCK_SHIFT] == slot_block_q[slot]) &&
        (job_tic_next[slot] >= job_first_next[slot]) && (job_tic_next[slot] < job_end_next[slot]);

    kg_corr_prep prep (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .start                 (prep_start_q[slot]),
        .length                (cfg.length),
        .periods               (cfg.periods),
        .pilot_secondary_length(cfg.pilot.secondary_length),
        .data_secondary_length (cfg.data.secondary_length),
        .chip                  (saved.chip),
        .period                (saved.period),
        .lengthened            (saved.lengthened),
        .fraction              (saved.fraction),
        .code_rate             (saved.code_rate),
        .carrier_rate          (saved.carrier_rate),
        .new_code_rate         (new_code_rate[slot]),
        .new_carrier_rate      (new_carrier_rate[slot]),
        .update_at_start       (start_update[slot]),
        .slew_at_start         (start_slew[slot]),
        .slew_chip             (update.slew_chip),
        .slew_period           (update.slew_period),
        .slew_lengthened       (update.slew_lengthened),
        .slew_fraction         (update.slew_fraction),
        .done                  (prep_done[slot]),
        .boundary_samples      (boundary_samples[slot]),
        .code_mult             (code_mult[slot][0]),
        .carrier_mult          (carrier_mult[slot][0]),
        .new_code_mult         (code_mult[slot][1]),
        .new_carrier_mult      (carrier_mult[slot][1]),
        .tail_chip             (tail_chip[slot]),
        .slew_tail_chip        (slew_tail_chip[slot]),
        .slew_pilot_back       (slew_pilot_back[slot]),
        .slew_data_back        (slew_data_back[slot])
    );
  end

  // Job constants, settled once the preparation is done and saved while the
  // job runs, so the sequencer starts its decisions from registers.
  logic [SLOTS-1:0] start_update_q;
  logic [SLOTS-1:0] start_stop_q;
  logic [SLOTS-1:0] start_slew_q;
  logic [SLOTS-1:0] mid_update_q;

  always_ff @(posedge clk) begin
    boundary_inside <= boundary_inside_next;
    stop_inside     <= stop_inside_next;
    tic_inside      <= tic_inside_next;
    job_first       <= job_first_next;
    job_end         <= job_end_next;
    job_boundary    <= job_boundary_next;
    job_tic         <= job_tic_next;
    start_update_q  <= start_update;
    start_stop_q    <= start_stop;
    start_slew_q    <= start_slew;
    mid_update_q    <= mid_update;
  end

  // ==========================================================================
  // Slot life cycle
  // ==========================================================================

  logic             replica_load;
  logic             replica_load_slot;
  logic             replica_reposition;
  logic             replica_reposition_slot;
  logic             replica_repositioned;
  logic             replica_repositioned_slot;
  logic [SLOTS-1:0] replica_ready;
  logic             run_take;
  logic             run_finish;
  logic             run_slot;
  logic [SLOTS-1:0] drained;
  logic [SLOTS-1:0] written;

  always_comb begin
    replica_load      = 1'b0;
    replica_load_slot = 1'b0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if ((slot_state_q[slot] == SLOT_PREP) && prep_done[slot] && !prep_start_q[slot]) begin
        replica_load      = 1'b1;
        replica_load_slot = 1'(slot);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!rst_n || clear) begin
        slot_state_q[slot] <= SLOT_EMPTY;
      end else begin
        case (slot_state_q[slot])
          SLOT_EMPTY: begin
            if (accept && (take_slot_q == 1'(slot))) begin
              slot_state_q[slot] <= SLOT_PREP;
            end
          end
          SLOT_PREP: begin
            if (replica_load && (replica_load_slot == 1'(slot))) begin
              slot_state_q[slot] <= SLOT_FILL;
            end
          end
          SLOT_FILL: begin
            if (replica_ready[slot]) begin
              slot_state_q[slot] <= SLOT_READY;
            end
          end
          SLOT_READY: begin
            if (run_take && (run_slot == 1'(slot))) begin
              slot_state_q[slot] <= SLOT_RUN;
            end
          end
          SLOT_RUN: begin
            if (run_finish && (run_slot == 1'(slot))) begin
              slot_state_q[slot] <= SLOT_DRAIN;
            end
          end
          SLOT_DRAIN: begin
            if (drained[slot]) begin
              slot_state_q[slot] <= SLOT_WRITE;
            end
          end
          SLOT_WRITE: begin
            if (written[slot]) begin
              slot_state_q[slot] <= SLOT_EMPTY;
            end
          end
          default: slot_state_q[slot] <= SLOT_EMPTY;
        endcase
      end
    end
  end

  // ==========================================================================
  // Ring reads
  // ==========================================================================

  logic [ SLOTS-1:0]                            read_valid;
  logic [ SLOTS-1:0][               BAND_W-1:0] read_band;
  logic                                         word_valid;
  logic                                         word_ready;
  logic [WORD_W-1:0]                            word_data;
  logic [ SLOTS-1:0]                            slot_bad;
  logic [ SLOTS-1:0][BLOCK_SHIFT-LANE_BITS-1:0] slot_bad_word;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_read_job
    assign read_valid[slot] = (slot_state_q[slot] != SLOT_EMPTY) && (slot_state_q[slot] != SLOT_PREP);
    assign read_band[slot] = slot_cfg_q[slot].band;
  end

  kg_corr_read reader (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .job_valid    (read_valid),
      .job_band     (read_band),
      .job_block    (slot_block_q),
      .job_first    (job_first),
      .job_end      (job_end),
      .ring         (ring),
      .ring_status  (ring_status),
      .word_valid   (word_valid),
      .word_ready   (word_ready),
      .word_data    (word_data),
      .slot_bad     (slot_bad),
      .slot_bad_word(slot_bad_word)
  );

  // ==========================================================================
  // Pass sequencer
  // ==========================================================================

  logic                                                             issue_valid;
  pass_t                                                            issue;
  logic             [SLOTS-1:0][               5:0]                 chips_available;
  logic             [SLOTS-1:0]                                     slot_ready;
  logic                                                             record_pop;
  logic             [SLOTS-1:0][       EPOCH_W-1:0]                 dump_epoch;
  logic             [SLOTS-1:0][SAMPLE_COUNT_W-1:0]                 dump_count;
  logic             [SLOTS-1:0][              39:0]                 dump_last;
  logic             [SLOTS-1:0][               7:0]                 dump_flags;
  logic             [SLOTS-1:0][       EPOCH_W-1:0]                 tic_epoch;
  logic             [SLOTS-1:0][              31:0]                 tic_code_rate;
  logic             [SLOTS-1:0][              31:0]                 tic_carrier_rate;
  logic             [SLOTS-1:0]                                     tic_latched;
  logic             [SLOTS-1:0]                                     boundary_seen;
  result_t          [SLOTS-1:0]                                     result;
  logic             [SLOTS-1:0]                                     result_used;
  logic             [SLOTS-1:0]                                     result_stopped;
  phase_t           [SLOTS-1:0]                                     result_phase_q;
  component_state_t [SLOTS-1:0]                                     result_pilot_q;
  component_state_t [SLOTS-1:0]                                     result_data_q;
  logic             [SLOTS-1:0][          TAPS-1:0][1:0][ACC_W-1:0] result_accumulators_q;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_ready
    assign slot_ready[slot] = (slot_state_q[slot] == SLOT_READY);
  end

  kg_corr_seq #(
      .NUM_LANES   (NUM_LANES),
      .RECORD_DEPTH(RECORD_DEPTH)
  ) sequencer (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .clear                  (clear),
      .slot_ready             (slot_ready),
      .slot_cfg_q             (slot_cfg_q),
      .slot_context_q         (slot_context_q),
      .slot_update_q          (slot_update_q),
      .slot_start_q           (slot_start_q),
      .slot_block_q           (slot_block_q),
      .slot_next_block_q      (slot_next_block_q),
      .boundary_inside        (boundary_inside),
      .stop_inside            (stop_inside),
      .tic_inside             (tic_inside),
      .job_first              (job_first),
      .job_end                (job_end),
      .job_boundary           (job_boundary),
      .job_tic                (job_tic),
      .start_update_q         (start_update_q),
      .start_stop_q           (start_stop_q),
      .start_slew_q           (start_slew_q),
      .mid_update_q           (mid_update_q),
      .new_code_rate          (new_code_rate),
      .new_carrier_rate       (new_carrier_rate),
      .new_taps               (new_taps),
      .chips_available        (chips_available),
      .replica_ready          (replica_ready),
      .replica_reposition     (replica_repositioned),
      .replica_reposition_slot(replica_repositioned_slot),
      .word_valid             (word_valid),
      .word_ready             (word_ready),
      .word_data              (word_data),
      .slot_bad               (slot_bad),
      .slot_bad_word          (slot_bad_word),
      .record_pop             (record_pop),
      .issue_valid_q          (issue_valid),
      .issue_q                (issue),
      .run_slot_q             (run_slot),
      .run_take               (run_take),
      .run_finish             (run_finish),
      .dump_epoch_q           (dump_epoch),
      .dump_count_q           (dump_count),
      .dump_last_q            (dump_last),
      .dump_flags_q           (dump_flags),
      .tic_epoch_q            (tic_epoch),
      .tic_code_rate_q        (tic_code_rate),
      .tic_carrier_rate_q     (tic_carrier_rate),
      .tic_latched_q          (tic_latched),
      .boundary_seen_q        (boundary_seen),
      .result_q               (result),
      .result_used_q          (result_used),
      .result_stopped_q       (result_stopped)
  );

  // ==========================================================================
  // Phases
  // ==========================================================================

  phase_t [SLOTS-1:0]                    load_phase;
  slew_t  [SLOTS-1:0]                    slew;
  logic   [SLOTS-1:0][CODE_LENGTH_W-1:0] slot_length;
  logic   [SLOTS-1:0][              7:0] slot_pilot_secondary_length;
  logic   [SLOTS-1:0][              7:0] slot_data_secondary_length;
  logic   [SLOTS-1:0][  SECONDARY_W-1:0] prompt_pilot_secondary;
  logic   [SLOTS-1:0][  SECONDARY_W-1:0] prompt_data_secondary;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_phase
    assign load_phase[slot] = '{
            fraction: slot_context_q[slot].fraction,
            carrier_phase: slot_context_q[slot].carrier_phase,
            carrier_cycles: slot_context_q[slot].carrier_cycles,
            chip: slot_context_q[slot].chip,
            period: slot_context_q[slot].period,
            pilot_secondary: prompt_pilot_secondary[slot],
            data_secondary: prompt_data_secondary[slot]
        };
    assign slew[slot] = '{
            chip: slot_update_q[slot].slew_chip,
            period: slot_update_q[slot].slew_period,
            pilot_move: slot_update_q[slot].slew_pilot.secondary,
            data_move: slot_update_q[slot].slew_data.secondary,
            fraction: slot_update_q[slot].slew_fraction
        };
    assign slot_length[slot] = slot_cfg_q[slot].length;
    assign slot_pilot_secondary_length[slot] = slot_cfg_q[slot].pilot.secondary_length;
    assign slot_data_secondary_length[slot] = slot_cfg_q[slot].data.secondary_length;
  end

  logic                                           wipe_valid;
  pass_t                                          wipe_pass;
  logic   [    NUM_LANES-1:0]                     wipe_enable;
  logic   [    NUM_LANES-1:0][               5:0] wipe_carrier_index;
  logic                                           state_valid;
  pass_t                                          state_pass;
  phase_t                                         state_phase;
  logic                                           lookup_valid;
  pass_t                                          lookup_pass;
  logic   [    ADVANCE_W-1:0]                     lookup_advance;
  logic   [    NUM_LANES-1:0]                     lookup_enable;
  logic   [    NUM_LANES-1:0][WINDOW_INDEX_W-1:0] lookup_index;
  logic   [    NUM_LANES-1:0][               7:0] lookup_fraction;
  logic   [    NUM_LANES-1:0][  SUBCARRIER_W-1:0] lookup_subcarrier;
  logic   [CODE_LENGTH_W-1:0]                     lookup_tail_chip;
  logic   [  SECONDARY_W-1:0]                     lookup_tail_pilot;
  logic   [  SECONDARY_W-1:0]                     lookup_tail_data;

  kg_corr_nco #(
      .NUM_LANES(NUM_LANES)
  ) nco (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .clear                 (clear),
      .pass_valid            (issue_valid),
      .pass                  (issue),
      .code_mult             (code_mult[issue.slot][issue.rate_new]),
      .carrier_mult          (carrier_mult[issue.slot][issue.rate_new]),
      .load_phase            (load_phase),
      .slew                  (slew),
      .slew_pilot_back       (slew_pilot_back),
      .slew_data_back        (slew_data_back),
      .slew_tail_chip        (slew_tail_chip),
      .length                (slot_length),
      .pilot_secondary_length(slot_pilot_secondary_length),
      .data_secondary_length (slot_data_secondary_length),
      .wipe_valid            (wipe_valid),
      .wipe_pass             (wipe_pass),
      .wipe_enable           (wipe_enable),
      .wipe_carrier_index    (wipe_carrier_index),
      .state_valid           (state_valid),
      .state_pass            (state_pass),
      .state_phase           (state_phase),
      .lookup_valid          (lookup_valid),
      .lookup_pass           (lookup_pass),
      .lookup_advance        (lookup_advance),
      .lookup_enable         (lookup_enable),
      .lookup_index          (lookup_index),
      .lookup_fraction       (lookup_fraction),
      .lookup_subcarrier     (lookup_subcarrier),
      .lookup_tail_chip      (lookup_tail_chip),
      .lookup_tail_pilot     (lookup_tail_pilot),
      .lookup_tail_data      (lookup_tail_data)
  );

  // TIC and write-back phases at stage D
  phase_t [SLOTS-1:0] tic_phase_q;

  always_ff @(posedge clk) begin
    if (state_valid && (state_pass.op == OP_CAPTURE)) begin
      tic_phase_q[state_pass.slot] <= state_phase;
    end
    if (state_valid && (state_pass.op == OP_END)) begin
      result_phase_q[state_pass.slot] <= state_phase;
    end
  end

  // ==========================================================================
  // Replica
  // ==========================================================================

  component_state_t                                          reposition_pilot;
  component_state_t                                          reposition_data;
  component_state_t [    SLOTS-1:0]                          tail_pilot;
  component_state_t [    SLOTS-1:0]                          tail_data;
  logic             [NUM_LANES-1:0][TAPS-1:0][REPLICA_W-1:0] replica;
  chan_cfg_t                                                 lookup_cfg;

  assign replica_reposition = lookup_valid && (lookup_pass.op == OP_BOUNDARY) && lookup_pass.slew;
  assign replica_reposition_slot = lookup_pass.slot;
  assign reposition_pilot = '{
          lfsr1: slot_update_q[lookup_pass.slot].slew_pilot.lfsr1,
          lfsr2: slot_update_q[lookup_pass.slot].slew_pilot.lfsr2,
          secondary: lookup_tail_pilot
      };
  assign reposition_data = '{
          lfsr1: slot_update_q[lookup_pass.slot].slew_data.lfsr1,
          lfsr2: slot_update_q[lookup_pass.slot].slew_data.lfsr2,
          secondary: lookup_tail_data
      };
  assign lookup_cfg = slot_cfg_q[lookup_pass.slot];

  kg_replica #(
      .NUM_LANES(NUM_LANES)
  ) replica_generator (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .load(replica_load),
      .load_slot(replica_load_slot),
      .load_cfg(slot_cfg_q[replica_load_slot]),
      .load_chip(tail_chip[replica_load_slot]),
      .load_pilot(slot_context_q[replica_load_slot].pilot),
      .load_data(slot_context_q[replica_load_slot].data),
      .reposition(replica_reposition),
      .reposition_slot(replica_reposition_slot),
      .repositioned(replica_repositioned),
      .repositioned_slot(replica_repositioned_slot),
      .reposition_chip(lookup_tail_chip),
      .reposition_pilot(reposition_pilot),
      .reposition_data(reposition_data),
      .ready(replica_ready),
      .prompt_pilot_secondary(prompt_pilot_secondary),
      .prompt_data_secondary(prompt_data_secondary),
      .chips_available(chips_available),
      .tail_pilot(tail_pilot),
      .tail_data(tail_data),
      .pass_valid(lookup_valid),
      .pass_slot(lookup_pass.slot),
      .pass_advance(lookup_advance),
      .lane_enable(lookup_enable),
      .lane_index(lookup_index),
      .lane_fraction(lookup_fraction),
      .lane_subcarrier(lookup_subcarrier),
      .tap_offsets           (lookup_pass.rate_new ? new_taps[lookup_pass.slot] :
                              slot_context_q[lookup_pass.slot].tap_offsets),
      .modulation(lookup_cfg.modulation),
      .data_enable(lookup_cfg.data_enable),
      .replica(replica),
      .codemem(codemem)
  );

  // The window has taken every earlier pass one cycle after the job end
  // reaches the lookup, when the window stage has moved on to it.
  logic end_at_window_q;
  logic end_at_window_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      end_at_window_q <= 1'b0;
    end else begin
      end_at_window_q <= lookup_valid && (lookup_pass.op == OP_END);
    end
    end_at_window_slot_q <= lookup_pass.slot;
    if (end_at_window_q) begin
      result_pilot_q[end_at_window_slot_q] <= tail_pilot[end_at_window_slot_q];
      result_data_q[end_at_window_slot_q]  <= tail_data[end_at_window_slot_q];
    end
  end

  // ==========================================================================
  // Wipe-off and accumulation
  // ==========================================================================

  logic  [SLOTS-1:0][TAPS-1:0][      1:0][ACC_W-1:0] initial_accumulators;
  logic                                              final_valid;
  pass_t                                             final_pass;
  logic  [ TAPS-1:0][     1:0][ACC_W-1:0]            accumulators;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_initial
    assign initial_accumulators[slot] = slot_context_q[slot].accumulators;
  end

  kg_corr_mac #(
      .NUM_LANES(NUM_LANES)
  ) mac (
      .clk                 (clk),
      .rst_n               (rst_n),
      .clear               (clear),
      .wipe_valid          (wipe_valid),
      .wipe_pass           (wipe_pass),
      .wipe_enable         (wipe_enable),
      .wipe_carrier_index  (wipe_carrier_index),
      .replica             (replica),
      .initial_accumulators(initial_accumulators),
      .final_valid         (final_valid),
      .final_pass          (final_pass),
      .accumulators        (accumulators)
  );

  // ==========================================================================
  // Records
  // ==========================================================================

  function automatic logic [RECORD_W-1:0] dump_record(
      input logic [BAND_W-1:0] band, input logic [CHANNEL_W-1:0] channel, input logic [7:0] flags,
      input logic [EPOCH_W-1:0] epoch, input logic [SAMPLE_COUNT_W-1:0] samples,
      input logic [39:0] last, input logic [TAPS-1:0][1:0][ACC_W-1:0] sums);
    logic [RECORD_W-1:0] record;
    record         = '0;
    record[3:0]    = REC_DUMP;
    record[5:4]    = band;
    record[12:6]   = channel;
    record[23:16]  = flags;
    record[63:32]  = epoch;
    record[87:64]  = samples;
    record[127:88] = last;
    for (int tap = 0; tap < TAPS; tap++) begin
      record[128+64*tap+:32] = sums[tap][0];
      record[160+64*tap+:32] = sums[tap][1];
    end
    return record;
  endfunction

  function automatic logic [RECORD_W-1:0] tic_record(
      input logic [BAND_W-1:0] band, input logic [CHANNEL_W-1:0] channel,
      input logic [COUNT_W-1:0] tic_count, input logic [EPOCH_W-1:0] epoch,
      input logic [7:0] period, input logic [CODE_LENGTH_W-1:0] chip,
      input logic [SECONDARY_W-1:0] secondary, input logic [CHIP_FRAC_W-1:0] fraction,
      input logic [31:0] carrier_phase, input logic [31:0] carrier_cycles,
      input logic [31:0] code_rate, input logic [31:0] carrier_rate);
    logic [RECORD_W-1:0] record;
    record          = '0;
    record[3:0]     = REC_TIC_LATCH;
    record[5:4]     = band;
    record[12:6]    = channel;
    record[95:32]   = tic_count;
    record[127:96]  = epoch;
    record[135:128] = period;
    record[149:136] = chip;
    record[158:152] = secondary;
    record[191:160] = fraction;
    record[223:192] = carrier_phase;
    record[255:224] = carrier_cycles;
    record[287:256] = code_rate;
    record[319:288] = carrier_rate;
    return record;
  endfunction

  logic                      record_push;
  logic [      RECORD_W-1:0] record_data;
  // Record passes take their entry when they are issued, so the queue
  // always has room when they arrive.
  logic                      unused_push_ready;
  logic [RECORD_COUNT_W-1:0] record_count;
  logic                      final_slot;
  logic [        BAND_W-1:0] final_band;
  logic [       COUNT_W-1:0] final_tic_count;

  assign final_slot = final_pass.slot;
  assign final_band = slot_cfg_q[final_slot].band;
  assign final_tic_count = slot_tic_sample_q[final_slot] << decim_shift(band_e'(final_band));

  assign record_push = final_valid && ((final_pass.op == OP_CAPTURE) ||
      ((final_pass.op == OP_BOUNDARY) && final_pass.dump));
  assign record_data = (final_pass.op == OP_CAPTURE) ? tic_record(
      final_band,
      slot_channel_q[final_slot],
      final_tic_count,
      tic_epoch[final_slot],
      tic_phase_q[final_slot].period[7:0],
      tic_phase_q[final_slot].chip,
      tic_phase_q[final_slot].pilot_secondary,
      tic_phase_q[final_slot].fraction,
      tic_phase_q[final_slot].carrier_phase,
      tic_phase_q[final_slot].carrier_cycles,
      tic_code_rate[final_slot],
      tic_carrier_rate[final_slot]
  ) : dump_record(
      final_band,
      slot_channel_q[final_slot],
      dump_flags[final_slot],
      dump_epoch[final_slot],
      dump_count[final_slot],
      dump_last[final_slot],
      accumulators
  );

  kg_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(RECORD_DEPTH)
  ) records (
      .clk     (clk),
      .rst_n   (rst_n && !clear),
      .wr_valid(record_push),
      .wr_ready(unused_push_ready),
      .wr_data (record_data),
      .rd_valid(dumps.valid),
      .rd_ready(dumps.ready),
      .rd_data (dumps.data),
      .count   (record_count)
  );

  assign record_pop = dumps.valid && dumps.ready;

  // ==========================================================================
  // Write-back
  // ==========================================================================

  // A write-back leaves after the records that entered the queue before its
  // job ended, and write-backs leave in job order.
  logic [SLOTS-1:0][RECORD_COUNT_W-1:0] records_ahead_q;
  logic                                 write_slot_q;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_drain
    assign drained[slot] = final_valid && (final_pass.op == OP_END) && (final_slot == 1'(slot));
    assign written[slot] = writeback.valid && writeback.ready && (write_slot_q == 1'(slot));
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (drained[slot]) begin
        records_ahead_q[slot] <= record_count - RECORD_COUNT_W'(record_pop);
      end else if (record_pop && (records_ahead_q[slot] != '0)) begin
        records_ahead_q[slot] <= records_ahead_q[slot] - 1'b1;
      end
    end
    if (final_valid && (final_pass.op == OP_END)) begin
      result_accumulators_q[final_slot] <= accumulators;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_slot_q <= 1'b0;
    end else if (writeback.valid && writeback.ready) begin
      write_slot_q <= !write_slot_q;
    end
  end

  assign writeback.valid       = rst_n && !clear && (slot_state_q[write_slot_q] == SLOT_WRITE) &&
      (records_ahead_q[write_slot_q] == '0);
  assign writeback.channel = slot_channel_q[write_slot_q];
  assign writeback.state = '{
          next_sample: result[write_slot_q].next_sample,
          started: 1'b1,
          epoch: result[write_slot_q].epoch,
          period: result_phase_q[write_slot_q].period,
          lengthened: result[write_slot_q].lengthened,
          chip: result_phase_q[write_slot_q].chip,
          fraction: result_phase_q[write_slot_q].fraction,
          pilot: result_pilot_q[write_slot_q],
          data: result_data_q[write_slot_q],
          carrier_phase: result_phase_q[write_slot_q].carrier_phase,
          carrier_cycles: result_phase_q[write_slot_q].carrier_cycles,
          code_rate: result[write_slot_q].code_rate,
          carrier_rate: result[write_slot_q].carrier_rate,
          tap_offsets: result[write_slot_q].tap_offsets,
          accumulators: result_accumulators_q[write_slot_q],
          sample_count: result[write_slot_q].sample_count,
          flags: result[write_slot_q].flags
      };
  assign writeback.boundary = boundary_seen[write_slot_q];
  assign writeback.update_used = result_used[write_slot_q];
  assign writeback.stopped = result_stopped[write_slot_q];
  assign writeback.overrun = slot_bad[write_slot_q];
  assign writeback.tic_latched = tic_latched[write_slot_q];

  // ==========================================================================
  // Fields read by other stages only
  // ==========================================================================

  logic unused_fields;
  assign unused_fields = ^{state_pass, lookup_pass, final_pass, lookup_cfg, tic_phase_q};

endmodule
