// ============================================================================
// kg_corr_jobs.sv : job slots and their preparation
// ============================================================================

module kg_corr_jobs
  import kg_pkg::*;
  import kg_corr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

           kg_if_dispatch.engine dispatch,
    output logic                 busy,

    // Slot contents
    output slot_state_e  [SLOTS-1:0]                    slot_state_q,
    output logic                                        take_slot_q,
    output logic         [SLOTS-1:0][    CHANNEL_W-1:0] slot_channel_q,
    output logic         [SLOTS-1:0][BLOCK_INDEX_W-1:0] slot_block_q,
    output logic         [SLOTS-1:0]                    slot_start_q,
    output chan_cfg_t    [SLOTS-1:0]                    slot_cfg_q,
    output chan_state_t  [SLOTS-1:0]                    slot_context_q,
    output chan_update_t [SLOTS-1:0]                    slot_update_q,
    output logic         [SLOTS-1:0][      INDEX_W-1:0] slot_tic_sample_q,

    // Preparation results
    output mult_t [SLOTS-1:0][              1:0][       MULTS-1:0] code_mult,
    output mult_t [SLOTS-1:0][              1:0][       MULTS-1:0] carrier_mult,
    output logic  [SLOTS-1:0][CODE_LENGTH_W-1:0]                   tail_chip,
    output logic  [SLOTS-1:0][CODE_LENGTH_W-1:0]                   slew_tail_chip,
    output logic  [SLOTS-1:0][  SECONDARY_W-1:0]                   slew_pilot_tail,
    output logic  [SLOTS-1:0][  SECONDARY_W-1:0]                   slew_data_tail,
    output logic  [SLOTS-1:0][             31:0]                   new_code_rate,
    output logic  [SLOTS-1:0][             31:0]                   new_carrier_rate,
    output logic  [SLOTS-1:0][  TAP_OFFSETS-1:0][TAP_OFFSET_W-1:0] new_taps,

    // Job constants
    output logic [SLOTS-1:0]                     boundary_inside,
    output logic [SLOTS-1:0]                     boundary_at_end,
    output logic [SLOTS-1:0]                     stop_inside,
    output logic [SLOTS-1:0]                     tic_inside,
    output logic [SLOTS-1:0][BLOCK_OFFSET_W-1:0] job_first,
    output logic [SLOTS-1:0][BLOCK_OFFSET_W-1:0] job_end,
    output logic [SLOTS-1:0][BLOCK_OFFSET_W-1:0] job_boundary,
    output logic [SLOTS-1:0][BLOCK_OFFSET_W-1:0] job_tic,
    output logic [SLOTS-1:0][              39:0] job_last_sample,
    output logic [SLOTS-1:0][       INDEX_W-1:0] job_end_sample,
    output logic [SLOTS-1:0][       INDEX_W-1:0] job_boundary_sample,
    output logic [SLOTS-1:0]                     start_update_q,
    output logic [SLOTS-1:0]                     start_stop_q,
    output logic [SLOTS-1:0]                     start_slew_q,
    output logic [SLOTS-1:0]                     mid_update_q,
    output logic [SLOTS-1:0]                     slew_window_q,

    // Life cycle events
    output logic             replica_load,
    output logic             replica_load_slot,
    input  logic [SLOTS-1:0] replica_ready,
    input  logic             run_take,
    input  logic             run_finish,
    input  logic             run_slot,
    input  logic [SLOTS-1:0] drained,
    input  logic [SLOTS-1:0] written
);

  localparam logic [BLOCK_OFFSET_W-1:0] BLOCK_END = BLOCK_OFFSET_W'(BLOCK_SAMPLES);

  // ==========================================================================
  // Job slots
  // ==========================================================================

  logic [SLOTS-1:0]              accepted_q;
  logic [SLOTS-1:0]              prep_start_q;
  logic [SLOTS-1:0][INDEX_W-1:0] slot_start_sample_q;
  logic [SLOTS-1:0]              slot_tic_valid_q;
  logic                          accept;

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

  // The next block index is formed in halves over two cycles, long before
  // the job needs it
  localparam int BLOCK_LOW_W = BLOCK_INDEX_W / 2;
  localparam int BLOCK_HIGH_W = BLOCK_INDEX_W - BLOCK_LOW_W;

  logic [SLOTS-1:0][BLOCK_INDEX_W-1:0] slot_next_block_q;
  logic [SLOTS-1:0][BLOCK_LOW_W:0] next_low_q;

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      next_low_q[slot] <= {1'b0, slot_block_q[slot][BLOCK_LOW_W-1:0]} + 1'b1;
      slot_next_block_q[slot] <= {
        slot_block_q[slot][BLOCK_INDEX_W-1:BLOCK_LOW_W] + BLOCK_HIGH_W'(next_low_q[slot][BLOCK_LOW_W]),
        next_low_q[slot][BLOCK_LOW_W-1:0]
      };
    end
  end

  // The preparation starts two cycles after the accept, once the update
  // tests on the new slot contents are registered.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      take_slot_q  <= 1'b0;
      accepted_q   <= '0;
      prep_start_q <= '0;
    end else begin
      accepted_q   <= '0;
      prep_start_q <= accepted_q;
      if (accept) begin
        take_slot_q             <= !take_slot_q;
        accepted_q[take_slot_q] <= 1'b1;
      end
    end
  end

  assign busy = (slot_state_q[0] != SLOT_EMPTY) || (slot_state_q[1] != SLOT_EMPTY);

  // ==========================================================================
  // Job preparation
  // ==========================================================================

  logic [SLOTS-1:0]                     prep_done;
  logic [SLOTS-1:0][              11:0] boundary_samples;

  logic [SLOTS-1:0]                     start_update;
  logic [SLOTS-1:0]                     start_stop;
  logic [SLOTS-1:0]                     start_slew;
  logic [SLOTS-1:0]                     mid_update;
  logic [SLOTS-1:0]                     slew_window;
  logic [SLOTS-1:0]                     boundary_inside_next;
  logic [SLOTS-1:0]                     boundary_at_end_next;
  logic [SLOTS-1:0]                     stop_inside_next;
  logic [SLOTS-1:0][BLOCK_OFFSET_W-1:0] job_first_next;
  logic [SLOTS-1:0][BLOCK_OFFSET_W-1:0] job_end_next;
  logic [SLOTS-1:0][BLOCK_OFFSET_W-1:0] job_boundary_next;
  logic [SLOTS-1:0][BLOCK_OFFSET_W-1:0] job_tic_next;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_prep
    chan_cfg_t           cfg;
    chan_state_t         saved;
    chan_update_t        update;
    logic         [12:0] boundary_sum_q;
    logic                boundary_none_q;
    logic                boundary_within;
    logic                boundary_last;
    logic                start_held;
    logic                unused_fields;

    assign cfg = slot_cfg_q[slot];
    assign saved = slot_context_q[slot];
    assign update = slot_update_q[slot];

    // Loop and tracking fields belong to other units
    assign unused_fields = ^{cfg, saved, update};

    // The rates of the new epoch are registered ahead of the preparation
    always_ff @(posedge clk) begin
      new_code_rate[slot] <= update.code_rate_valid ? update.code_rate : saved.code_rate;
      new_carrier_rate[slot] <= update.carrier_rate_valid ? update.carrier_rate : saved.carrier_rate;
    end
    assign new_taps[slot] = update.taps_valid ? update.tap_offsets : saved.tap_offsets;

    // A START is an epoch boundary of its own: an update for the start
    // epoch applies at the start sample. Any other update applies at the
    // first sample of the epoch it names, the one after the current epoch.
    assign start_update[slot] = slot_start_q[slot] && update.valid && (update.epoch == saved.epoch);
    assign start_stop[slot] = start_update[slot] && update.stop;
    assign start_slew[slot] = start_update[slot] && update.slew_valid && !update.stop;
    assign mid_update[slot]   = !start_update[slot] && update.valid &&
        (update.epoch == saved.epoch + 1'b1);

    // Every job starts at the next sample of its context, which is the
    // first sample of the block except for a START or a job held back
    assign job_first_next[slot] = BLOCK_OFFSET_W'(slot_start_sample_q[slot][BLOCK_SHIFT-1:0]);

    // The boundary offset is registered before its compares
    always_ff @(posedge clk) begin
      boundary_sum_q  <= 13'(job_first_next[slot]) + 13'(boundary_samples[slot]);
      boundary_none_q <= (boundary_samples[slot] == 12'hFFF);
    end

    // A START job holds back the block's last sample when its epoch ends
    // there, because its stage is that of the start epoch
    assign boundary_within = !boundary_none_q && (boundary_sum_q <= 13'(BLOCK_SAMPLES));
    assign boundary_last = (boundary_sum_q == 13'(BLOCK_SAMPLES));
    assign start_held = slot_start_q[slot] && boundary_last;
    assign boundary_inside_next[slot] = !start_stop[slot] && boundary_within && !start_held;
    assign job_boundary_next[slot] = BLOCK_OFFSET_W'(boundary_sum_q);
    assign stop_inside_next[slot] = boundary_inside_next[slot] && mid_update[slot] && update.stop;
    assign boundary_at_end_next[slot] = (boundary_inside_next[slot] && boundary_last) ||
        stop_inside_next[slot];

    always_comb begin
      if (start_stop[slot]) begin
        job_end_next[slot] = job_first_next[slot];
      end else if (stop_inside_next[slot]) begin
        job_end_next[slot] = job_boundary_next[slot];
      end else if (start_held) begin
        job_end_next[slot] = BLOCK_END - 1'b1;
      end else begin
        job_end_next[slot] = BLOCK_END;
      end
    end
    assign job_tic_next[slot] = BLOCK_OFFSET_W'(slot_tic_sample_q[slot][BLOCK_SHIFT-1:0]);

    // The slewed window is filled for a slew at the start sample or at an
    // epoch end inside the block
    assign slew_window[slot] = start_slew[slot] || (boundary_inside_next[slot] &&
        mid_update[slot] && update.slew_valid && !update.stop);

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
        .pilot_secondary       (saved.pilot.secondary),
        .data_secondary        (saved.data.secondary),
        .lengthened            (saved.lengthened),
        .fraction              (saved.fraction),
        .code_rate             (saved.code_rate),
        .carrier_rate          (saved.carrier_rate),
        .new_code_rate         (new_code_rate[slot]),
        .new_carrier_rate      (new_carrier_rate[slot]),
        .update_at_start       (start_update_q[slot]),
        .slew_at_start         (start_slew_q[slot]),
        .slew_chip             (update.slew_chip),
        .slew_period           (update.slew_period),
        .slew_lengthened       (update.slew_lengthened),
        .slew_fraction         (update.slew_fraction),
        .slew_pilot_move       (update.slew_pilot.secondary),
        .slew_data_move        (update.slew_data.secondary),
        .done                  (prep_done[slot]),
        .boundary_samples      (boundary_samples[slot]),
        .code_mult             (code_mult[slot][0]),
        .carrier_mult          (carrier_mult[slot][0]),
        .new_code_mult         (code_mult[slot][1]),
        .new_carrier_mult      (carrier_mult[slot][1]),
        .tail_chip             (tail_chip[slot]),
        .slew_tail_chip        (slew_tail_chip[slot]),
        .slew_pilot_tail       (slew_pilot_tail[slot]),
        .slew_data_tail        (slew_data_tail[slot])
    );
  end

  // Job constants, settled once the preparation is done and saved while the
  // job runs, so the sequencer starts its decisions from registers. Those
  // of the boundary settle a cycle after the done flag, when the replica
  // load that follows it takes the slewed window flag. The TIC test and the
  // sample indices are formed one cycle later from the saved constants,
  // which the replica fill hides.

  always_ff @(posedge clk) begin
    boundary_inside <= boundary_inside_next;
    boundary_at_end <= boundary_at_end_next;
    stop_inside     <= stop_inside_next;
    job_first       <= job_first_next;
    job_end         <= job_end_next;
    job_boundary    <= job_boundary_next;
    job_tic         <= job_tic_next;
    start_update_q  <= start_update;
    start_stop_q    <= start_stop;
    start_slew_q    <= start_slew;
    mid_update_q    <= mid_update;
    slew_window_q   <= slew_window;
  end

  // Sample indices are formed without a carry into the block index. A job
  // that runs to the block end, or an epoch that ends with the block, takes
  // the next block index.
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      job_last_sample[slot] <= {
        slot_block_q[slot][39-BLOCK_SHIFT:0], BLOCK_SHIFT'(job_boundary[slot] - 1'b1)
      };
      job_end_sample[slot] <= (job_end[slot] == BLOCK_END) ? {slot_next_block_q[slot], BLOCK_SHIFT'(0)} :
          {slot_block_q[slot], BLOCK_SHIFT'(job_end[slot])};
      job_boundary_sample[slot] <= (job_boundary[slot] == BLOCK_END) ?
          {slot_next_block_q[slot], BLOCK_SHIFT'(0)} :
          {slot_block_q[slot], BLOCK_SHIFT'(job_boundary[slot])};
      tic_inside[slot] <= slot_tic_valid_q[slot] &&
          (slot_tic_sample_q[slot][INDEX_W-1:BLOCK_SHIFT] == slot_block_q[slot]) &&
          (job_tic[slot] >= job_first[slot]) && (job_tic[slot] < job_end[slot]);
    end
  end

  // ==========================================================================
  // Slot life cycle
  // ==========================================================================

  // Jobs load their replica windows in dispatch order, so the slot that
  // loads next is a register and the load fields are selected by a flop
  logic load_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      load_slot_q <= 1'b0;
    end else if (replica_load) begin
      load_slot_q <= !load_slot_q;
    end
  end

  // The load is a register as well, because it steers much of the replica
  logic replica_load_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      replica_load_q <= 1'b0;
    end else begin
      replica_load_q <= !replica_load_q && (slot_state_q[load_slot_q] == SLOT_PREP) &&
          prep_done[load_slot_q] && !accepted_q[load_slot_q] && !prep_start_q[load_slot_q];
    end
  end

  assign replica_load_slot = load_slot_q;
  assign replica_load      = replica_load_q;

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

endmodule
