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

  localparam int RECORD_DEPTH = 2;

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

  slot_state_e  [SLOTS-1:0]                                       slot_state_q;
  logic         [SLOTS-1:0][     CHANNEL_W-1:0]                   slot_channel_q;
  logic         [SLOTS-1:0][ BLOCK_INDEX_W-1:0]                   slot_block_q;
  logic         [SLOTS-1:0]                                       slot_start_q;
  chan_cfg_t    [SLOTS-1:0]                                       slot_cfg_q;
  chan_state_t  [SLOTS-1:0]                                       slot_context_q;
  chan_update_t [SLOTS-1:0]                                       slot_update_q;
  logic         [SLOTS-1:0][       INDEX_W-1:0]                   slot_tic_sample_q;
  mult_t        [SLOTS-1:0][               1:0][       MULTS-1:0] code_mult;
  mult_t        [SLOTS-1:0][               1:0][       MULTS-1:0] carrier_mult;
  logic         [SLOTS-1:0][ CODE_LENGTH_W-1:0]                   tail_chip;
  logic         [SLOTS-1:0][ CODE_LENGTH_W-1:0]                   slew_tail_chip;
  logic         [SLOTS-1:0][   SECONDARY_W-1:0]                   slew_pilot_tail;
  logic         [SLOTS-1:0][   SECONDARY_W-1:0]                   slew_data_tail;
  logic         [SLOTS-1:0][              31:0]                   new_code_rate;
  logic         [SLOTS-1:0][              31:0]                   new_carrier_rate;
  logic         [SLOTS-1:0][   TAP_OFFSETS-1:0][TAP_OFFSET_W-1:0] new_taps;
  logic         [SLOTS-1:0]                                       boundary_inside;
  logic         [SLOTS-1:0]                                       boundary_at_end;
  logic         [SLOTS-1:0]                                       stop_inside;
  logic         [SLOTS-1:0]                                       tic_inside;
  logic         [SLOTS-1:0][BLOCK_OFFSET_W-1:0]                   job_first;
  logic         [SLOTS-1:0][BLOCK_OFFSET_W-1:0]                   job_end;
  logic         [SLOTS-1:0][BLOCK_OFFSET_W-1:0]                   job_boundary;
  logic         [SLOTS-1:0][BLOCK_OFFSET_W-1:0]                   job_tic;
  logic         [SLOTS-1:0][              39:0]                   job_last_sample;
  logic         [SLOTS-1:0][       INDEX_W-1:0]                   job_end_sample;
  logic         [SLOTS-1:0][       INDEX_W-1:0]                   job_boundary_sample;
  logic         [SLOTS-1:0]                                       start_update_q;
  logic         [SLOTS-1:0]                                       start_stop_q;
  logic         [SLOTS-1:0]                                       start_slew_q;
  logic         [SLOTS-1:0]                                       mid_update_q;
  logic         [SLOTS-1:0]                                       slew_window_q;
  logic                                                           replica_load;
  logic                                                           replica_load_slot;
  logic         [SLOTS-1:0]                                       replica_ready;
  logic                                                           run_take;
  logic                                                           run_finish;
  logic                                                           run_slot;
  logic         [SLOTS-1:0]                                       drained;
  logic         [SLOTS-1:0]                                       written;

  // The unit testbench reads the slot taken next
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                           take_slot_q;
  /* verilator lint_on UNUSEDSIGNAL */

  kg_corr_jobs jobs (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (clear),
      .dispatch           (dispatch),
      .busy               (busy),
      .slot_state_q       (slot_state_q),
      .take_slot_q        (take_slot_q),
      .slot_channel_q     (slot_channel_q),
      .slot_block_q       (slot_block_q),
      .slot_start_q       (slot_start_q),
      .slot_cfg_q         (slot_cfg_q),
      .slot_context_q     (slot_context_q),
      .slot_update_q      (slot_update_q),
      .slot_tic_sample_q  (slot_tic_sample_q),
      .code_mult          (code_mult),
      .carrier_mult       (carrier_mult),
      .tail_chip          (tail_chip),
      .slew_tail_chip     (slew_tail_chip),
      .slew_pilot_tail    (slew_pilot_tail),
      .slew_data_tail     (slew_data_tail),
      .new_code_rate      (new_code_rate),
      .new_carrier_rate   (new_carrier_rate),
      .new_taps           (new_taps),
      .boundary_inside    (boundary_inside),
      .boundary_at_end    (boundary_at_end),
      .stop_inside        (stop_inside),
      .tic_inside         (tic_inside),
      .job_first          (job_first),
      .job_end            (job_end),
      .job_boundary       (job_boundary),
      .job_tic            (job_tic),
      .job_last_sample    (job_last_sample),
      .job_end_sample     (job_end_sample),
      .job_boundary_sample(job_boundary_sample),
      .start_update_q     (start_update_q),
      .start_stop_q       (start_stop_q),
      .start_slew_q       (start_slew_q),
      .mid_update_q       (mid_update_q),
      .slew_window_q      (slew_window_q),
      .replica_load       (replica_load),
      .replica_load_slot  (replica_load_slot),
      .replica_ready      (replica_ready),
      .run_take           (run_take),
      .run_finish         (run_finish),
      .run_slot           (run_slot),
      .drained            (drained),
      .written            (written)
  );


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

  logic                                                          issue_valid;
  pass_t                                                         issue;
  logic             [SLOTS-1:0][       WINDOWS-1:0][CHIPS_W-1:0] chips_available;
  logic             [SLOTS-1:0]                                  slot_ready;
  logic                                                          record_pop;
  logic             [SLOTS-1:0][       EPOCH_W-1:0]              dump_epoch;
  logic             [SLOTS-1:0][SAMPLE_COUNT_W-1:0]              dump_count;
  logic             [SLOTS-1:0][              39:0]              dump_last;
  logic             [SLOTS-1:0][               7:0]              dump_flags;
  logic             [SLOTS-1:0][       EPOCH_W-1:0]              tic_epoch;
  logic             [SLOTS-1:0][              31:0]              tic_code_rate;
  logic             [SLOTS-1:0][              31:0]              tic_carrier_rate;
  logic             [SLOTS-1:0]                                  tic_latched;
  logic             [SLOTS-1:0]                                  boundary_seen;
  result_t          [SLOTS-1:0]                                  result;
  logic             [SLOTS-1:0]                                  result_used;
  logic             [SLOTS-1:0]                                  result_stopped;
  component_state_t [SLOTS-1:0]                                  result_pilot_q;
  component_state_t [SLOTS-1:0]                                  result_data_q;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_ready
    assign slot_ready[slot] = (slot_state_q[slot] == SLOT_READY);
  end

  kg_corr_seq #(
      .NUM_LANES   (NUM_LANES),
      .RECORD_DEPTH(RECORD_DEPTH)
  ) sequencer (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (clear),
      .slot_ready         (slot_ready),
      .slot_cfg_q         (slot_cfg_q),
      .slot_context_q     (slot_context_q),
      .slot_update_q      (slot_update_q),
      .slot_start_q       (slot_start_q),
      .boundary_inside    (boundary_inside),
      .boundary_at_end    (boundary_at_end),
      .stop_inside        (stop_inside),
      .tic_inside         (tic_inside),
      .job_first          (job_first),
      .job_end            (job_end),
      .job_boundary       (job_boundary),
      .job_tic            (job_tic),
      .job_last_sample    (job_last_sample),
      .job_end_sample     (job_end_sample),
      .job_boundary_sample(job_boundary_sample),
      .start_update_q     (start_update_q),
      .start_stop_q       (start_stop_q),
      .start_slew_q       (start_slew_q),
      .mid_update_q       (mid_update_q),
      .new_code_rate      (new_code_rate),
      .new_carrier_rate   (new_carrier_rate),
      .new_taps           (new_taps),
      .chips_available    (chips_available),
      .word_valid         (word_valid),
      .word_ready         (word_ready),
      .word_data          (word_data),
      .slot_bad           (slot_bad),
      .slot_bad_word      (slot_bad_word),
      .record_pop         (record_pop),
      .issue_valid_q      (issue_valid),
      .issue_q            (issue),
      .run_slot_q         (run_slot),
      .run_take           (run_take),
      .run_finish         (run_finish),
      .dump_epoch_q       (dump_epoch),
      .dump_count_q       (dump_count),
      .dump_last_q        (dump_last),
      .dump_flags_q       (dump_flags),
      .tic_epoch_q        (tic_epoch),
      .tic_code_rate_q    (tic_code_rate),
      .tic_carrier_rate_q (tic_carrier_rate),
      .tic_latched_q      (tic_latched),
      .boundary_seen_q    (boundary_seen),
      .result_q           (result),
      .result_used_q      (result_used),
      .result_stopped_q   (result_stopped)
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
  logic   [SLOTS-1:0][  SECONDARY_W-1:0] slewed_pilot_secondary;
  logic   [SLOTS-1:0][  SECONDARY_W-1:0] slewed_data_secondary;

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
            pilot_secondary: slewed_pilot_secondary[slot],
            data_secondary: slewed_data_secondary[slot],
            fraction: slot_update_q[slot].slew_fraction
        };
    assign slot_length[slot] = slot_cfg_q[slot].length;
    assign slot_pilot_secondary_length[slot] = slot_cfg_q[slot].pilot.secondary_length;
    assign slot_data_secondary_length[slot] = slot_cfg_q[slot].data.secondary_length;
  end

  logic                                       wipe_valid;
  pass_t                                      wipe_pass;
  logic   [NUM_LANES-1:0]                     wipe_enable;
  logic   [NUM_LANES-1:0][               5:0] wipe_carrier_index;
  logic                                       state_valid;
  pass_t                                      state_pass;
  phase_t                                     state_phase;
  logic                                       lookup_valid;
  pass_t                                      lookup_pass;
  logic   [ADVANCE_W-1:0]                     lookup_advance;
  logic   [NUM_LANES-1:0]                     lookup_enable;
  logic   [NUM_LANES-1:0][WINDOW_INDEX_W-1:0] lookup_index;
  logic   [NUM_LANES-1:0][               7:0] lookup_fraction;
  logic   [NUM_LANES-1:0][  SUBCARRIER_W-1:0] lookup_subcarrier;

  kg_corr_nco #(
      .NUM_LANES(NUM_LANES)
  ) nco (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .clear                 (clear),
      .pass_valid            (issue_valid),
      .pass                  (issue),
      .code_mult             (code_mult),
      .carrier_mult          (carrier_mult),
      .load_phase            (load_phase),
      .slew                  (slew),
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
      .lookup_subcarrier     (lookup_subcarrier)
  );


  // ==========================================================================
  // Replica
  // ==========================================================================

  component_state_t                                          slewed_pilot;
  component_state_t                                          slewed_data;
  component_state_t [    SLOTS-1:0]                          tail_pilot;
  component_state_t [    SLOTS-1:0]                          tail_data;
  logic             [NUM_LANES-1:0][TAPS-1:0][REPLICA_W-1:0] replica;
  chan_cfg_t                                                 lookup_cfg;

  // Positioned LFSR states of the slew with the tail secondary indices
  assign slewed_pilot = '{
          lfsr1: slot_update_q[replica_load_slot].slew_pilot.lfsr1,
          lfsr2: slot_update_q[replica_load_slot].slew_pilot.lfsr2,
          secondary: slew_pilot_tail[replica_load_slot]
      };
  assign slewed_data = '{
          lfsr1: slot_update_q[replica_load_slot].slew_data.lfsr1,
          lfsr2: slot_update_q[replica_load_slot].slew_data.lfsr2,
          secondary: slew_data_tail[replica_load_slot]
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
      .load_slewed(slew_window_q[replica_load_slot]),
      .slewed_chip(slew_tail_chip[replica_load_slot]),
      .slewed_pilot(slewed_pilot),
      .slewed_data(slewed_data),
      .ready(replica_ready),
      .prompt_pilot_secondary(prompt_pilot_secondary),
      .prompt_data_secondary(prompt_data_secondary),
      .slewed_pilot_secondary(slewed_pilot_secondary),
      .slewed_data_secondary(slewed_data_secondary),
      .chips_available(chips_available),
      .tail_pilot(tail_pilot),
      .tail_data(tail_data),
      .pass_valid(lookup_valid),
      .pass_slot(lookup_pass.slot),
      .pass_slew(lookup_pass.slew),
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
  logic                                              early_valid;
  pass_t                                             early_pass;
  logic  [ TAPS-1:0][     1:0][ACC_W-1:0]            early_accumulators;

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
      .accumulators        (accumulators),
      .early_valid         (early_valid),
      .early_pass          (early_pass),
      .early_accumulators  (early_accumulators)
  );

  // ==========================================================================
  // Records and write-back
  // ==========================================================================

  kg_corr_output #(
      .RECORD_DEPTH(RECORD_DEPTH)
  ) output_stage (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .dumps             (dumps),
      .writeback         (writeback),
      .slot_state_q      (slot_state_q),
      .slot_channel_q    (slot_channel_q),
      .slot_cfg_q        (slot_cfg_q),
      .slot_tic_sample_q (slot_tic_sample_q),
      .slot_bad          (slot_bad),
      .state_valid       (state_valid),
      .state_pass        (state_pass),
      .state_phase       (state_phase),
      .early_valid       (early_valid),
      .early_pass        (early_pass),
      .early_accumulators(early_accumulators),
      .final_valid       (final_valid),
      .final_pass        (final_pass),
      .accumulators      (accumulators),
      .dump_epoch        (dump_epoch),
      .dump_count        (dump_count),
      .dump_last         (dump_last),
      .dump_flags        (dump_flags),
      .tic_epoch         (tic_epoch),
      .tic_code_rate     (tic_code_rate),
      .tic_carrier_rate  (tic_carrier_rate),
      .tic_latched       (tic_latched),
      .boundary_seen     (boundary_seen),
      .result            (result),
      .result_used       (result_used),
      .result_stopped    (result_stopped),
      .result_pilot_q    (result_pilot_q),
      .result_data_q     (result_data_q),
      .record_pop        (record_pop),
      .drained           (drained),
      .written           (written)
  );

  // ==========================================================================
  // Fields read by other stages only
  // ==========================================================================

  logic unused_fields;
  assign unused_fields = ^{lookup_pass, lookup_cfg};

endmodule
