// ============================================================================
// kg_time_pending.sv : TIC slots, pending channels and completion
// ============================================================================

module kg_time_pending
  import kg_pkg::*;
  import kg_time_pkg::*;
#(
    parameter int NUM_CHANNELS = 128
) (
    input logic clk,
    input logic rst_n,

    // Timebase
    input logic               restart,
    input logic [COUNT_W-1:0] latest,

    // New TIC
    input logic                    set_valid,
    input logic [  TIC_SLOT_W-1:0] set_slot,
    input logic [     COUNT_W-1:0] set_count,
    input logic [TIC_NUMBER_W-1:0] set_number,

    // Scheduler and rings
          kg_if_tic.time_unit                                tic,
    input logic               [BANDS-1:0]                    newest_valid,
    input logic               [BANDS-1:0][BLOCK_INDEX_W-1:0] newest,

    // Slots toward the record merge
    output logic [TIC_SLOTS-1:0]                   busy,
    output logic [TIC_SLOTS-1:0]                   live,
    output logic [TIC_SLOTS-1:0][     COUNT_W-1:0] slot_count,
    output logic [TIC_SLOTS-1:0][TIC_NUMBER_W-1:0] slot_number,
    output logic [TIC_SLOTS-1:0][NUM_CHANNELS-1:0] owed,
    output logic                                   oldest,
    output logic [TIC_SLOTS-1:0]                   done_ready,
    output logic [TIC_SLOTS-1:0]                   done_missed,
    output logic [TIC_SLOTS-1:0]                   done_aborted,
    output logic [TIC_SLOTS-1:0][             7:0] written,

    // Records taken by the merge
    input logic                  owed_taken,
    input logic [TIC_SLOT_W-1:0] owed_slot,
    input logic [ CHANNEL_W-1:0] owed_channel,
    input logic                  latch_taken,
    input logic [TIC_SLOT_W-1:0] latch_slot,
    input logic                  done_taken,
    input logic [TIC_SLOT_W-1:0] done_slot
);

  localparam int CH_W = $clog2(NUM_CHANNELS);
  localparam int HALF_W = COUNT_W / 2;
  localparam int BLOCK_HALF_W = BLOCK_INDEX_W / 2;
  localparam int LANES = 2;  // write-backs and stops
  localparam int LANE_RESOLVE = 0;
  localparam int LANE_STOP = 1;
  localparam int NEWEST_DELAY = 2;

  typedef logic [TIC_OUTSTANDING_W-1:0] outstanding_t;

  // One band code for each decimation, and the decimation of each code
  localparam int SHIFTS = 3;
  localparam logic [SHIFTS-1:0][BAND_W-1:0] SHIFT_BAND = {BAND_L5, BAND_G1, BAND_L1};

  function automatic int shift_of(input logic [BAND_W-1:0] sub_band);
    case (sub_band)
      BAND_L1: shift_of = 0;
      BAND_G1: shift_of = 1;
      default: shift_of = 2;
    endcase
  endfunction

  function automatic logic [INDEX_W-1:0] tic_sample(input logic [COUNT_W-1:0] count,
                                                    input logic [BAND_W-1:0] sub_band);
    case (sub_band)
      BAND_L1: tic_sample = count >> DECIM_SHIFT_L1;
      BAND_G1: tic_sample = count >> DECIM_SHIFT_G1;
      default: tic_sample = count >> DECIM_SHIFT_L5;
    endcase
  endfunction

  // ==========================================================================
  // Slot state
  // ==========================================================================

  logic         [TIC_SLOTS-1:0]                   valid_q;
  logic         [TIC_SLOTS-1:0]                   aborting_q;
  logic         [TIC_SLOTS-1:0][     COUNT_W-1:0] count_q;
  logic         [TIC_SLOTS-1:0][TIC_NUMBER_W-1:0] number_q;
  logic         [TIC_SLOTS-1:0]                   missed_q;
  logic         [TIC_SLOTS-1:0]                   received_q;
  outstanding_t [TIC_SLOTS-1:0]                   outstanding_q;
  logic         [TIC_SLOTS-1:0][             7:0] written_q;
  logic         [TIC_SLOTS-1:0][NUM_CHANNELS-1:0] pending_q;
  logic         [TIC_SLOTS-1:0][NUM_CHANNELS-1:0] owed_q;
  logic                                           oldest_q;

  // The compares against a slot's count run a few cycles behind it, so a
  // newly set slot takes none of their results until they have caught up
  localparam int FRESH_CYCLES = 4;

  logic [TIC_SLOTS-1:0][FRESH_CYCLES-1:0] fresh_q;
  logic [TIC_SLOTS-1:0]                   settled;

  always_comb begin
    for (int slot = 0; slot < TIC_SLOTS; slot++) begin
      settled[slot] = &fresh_q[slot];
    end
  end

  // ==========================================================================
  // Write-back and stop lanes
  // ==========================================================================

  // Each event is compared with the TIC sample of every slot over two
  // cycles and applied in the third, the write-back before a stop of the
  // same cycle. A channel in a lane is kept out of the skip below.
  logic [LANES-1:0]                event_valid;
  logic [LANES-1:0][CHANNEL_W-1:0] event_channel;
  logic [LANES-1:0][  INDEX_W-1:0] event_next;

  logic [LANES-1:0]                first_valid_q;
  logic [LANES-1:0][CHANNEL_W-1:0] first_channel_q;
  logic [LANES-1:0][  INDEX_W-1:0] first_next_q;
  logic [LANES-1:0][   BAND_W-1:0] first_band_q;
  logic                            first_latched_q;

  logic [LANES-1:0]                apply_valid_q;
  logic [LANES-1:0][CHANNEL_W-1:0] apply_channel_q;
  logic                            apply_latched_q;
  logic [LANES-1:0][TIC_SLOTS-1:0] low_gt_q;
  logic [LANES-1:0][TIC_SLOTS-1:0] high_gt_q;
  logic [LANES-1:0][TIC_SLOTS-1:0] high_eq_q;
  logic [LANES-1:0][TIC_SLOTS-1:0] passed;

  assign event_valid[LANE_RESOLVE]   = tic.resolve_valid;
  assign event_channel[LANE_RESOLVE] = tic.resolve_channel;
  assign event_next[LANE_RESOLVE]    = tic.resolve_next;
  assign event_valid[LANE_STOP]      = tic.stop_valid;
  assign event_channel[LANE_STOP]    = tic.stop_channel;
  assign event_next[LANE_STOP]       = tic.stop_next;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      first_valid_q <= '0;
      apply_valid_q <= '0;
    end else begin
      first_valid_q <= event_valid;
      apply_valid_q <= first_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      first_channel_q[lane] <= event_channel[lane];
      first_next_q[lane]    <= event_next[lane];
      first_band_q[lane]    <= tic.band[CH_W'(event_channel[lane])];
    end
    first_latched_q <= tic.resolve_latched;

    // The sample is compared in each decimation, and the band picks one of
    // the results rather than the sample
    for (int lane = 0; lane < LANES; lane++) begin
      apply_channel_q[lane] <= first_channel_q[lane];
      for (int slot = 0; slot < TIC_SLOTS; slot++) begin
        logic [SHIFTS-1:0] low_gt;
        logic [SHIFTS-1:0] high_gt;
        logic [SHIFTS-1:0] high_eq;
        for (int shift = 0; shift < SHIFTS; shift++) begin
          logic [INDEX_W-1:0] sample;
          sample = tic_sample(count_q[slot], SHIFT_BAND[shift]);
          low_gt[shift] = first_next_q[lane][HALF_W-1:0] > sample[HALF_W-1:0];
          high_gt[shift] = first_next_q[lane][INDEX_W-1:HALF_W] > sample[INDEX_W-1:HALF_W];
          high_eq[shift] = first_next_q[lane][INDEX_W-1:HALF_W] == sample[INDEX_W-1:HALF_W];
        end
        low_gt_q[lane][slot]  <= low_gt[shift_of(first_band_q[lane])];
        high_gt_q[lane][slot] <= high_gt[shift_of(first_band_q[lane])];
        high_eq_q[lane][slot] <= high_eq[shift_of(first_band_q[lane])];
      end
    end
    apply_latched_q <= first_latched_q;
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int slot = 0; slot < TIC_SLOTS; slot++) begin
        passed[lane][slot] = settled[slot] &&
            (high_gt_q[lane][slot] || (high_eq_q[lane][slot] && low_gt_q[lane][slot]));
      end
    end
  end

  // Channels with an event in flight
  logic [NUM_CHANNELS-1:0] in_flight;

  always_comb begin
    in_flight = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (first_valid_q[lane]) begin
        in_flight[CH_W'(first_channel_q[lane])] = 1'b1;
      end
      if (apply_valid_q[lane]) begin
        in_flight[CH_W'(apply_channel_q[lane])] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Skip of channels that start after the TIC sample
  // ==========================================================================

  // A channel still waiting for a block beyond the newest complete one, when
  // that block holds or follows the TIC sample, has passed the TIC or will
  // start after it. The ring view is kept older than the scheduler's, which
  // follows each block completion a cycle or two later.
  logic [NEWEST_DELAY-1:0][BANDS-1:0]                    newest_valid_q;
  logic [NEWEST_DELAY-1:0][BANDS-1:0][BLOCK_INDEX_W-1:0] newest_q;
  logic [   TIC_SLOTS-1:0][BANDS-1:0]                    block_low_ge_q;
  logic [   TIC_SLOTS-1:0][BANDS-1:0]                    block_high_gt_q;
  logic [   TIC_SLOTS-1:0][BANDS-1:0]                    block_high_eq_q;
  logic [   TIC_SLOTS-1:0][BANDS-1:0]                    block_valid_q;
  logic [   TIC_SLOTS-1:0][BANDS-1:0]                    block_done_q;
  logic [NUM_CHANNELS-1:0]                               ahead_q;

  always_ff @(posedge clk) begin
    newest_valid_q[0] <= newest_valid;
    newest_q[0]       <= newest;
    for (int stage = 1; stage < NEWEST_DELAY; stage++) begin
      newest_valid_q[stage] <= newest_valid_q[stage-1];
      newest_q[stage]       <= newest_q[stage-1];
    end

    for (int slot = 0; slot < TIC_SLOTS; slot++) begin
      for (int band = 0; band < BANDS; band++) begin
        logic [BLOCK_INDEX_W-1:0] block;
        block = BLOCK_INDEX_W'(tic_sample(count_q[slot], BAND_W'(band)) >> BLOCK_SHIFT);
        block_low_ge_q[slot][band] <= newest_q[NEWEST_DELAY-1][band][BLOCK_HALF_W-1:0] >=
            block[BLOCK_HALF_W-1:0];
        block_high_gt_q[slot][band] <= newest_q[NEWEST_DELAY-1][band][BLOCK_INDEX_W-1:BLOCK_HALF_W] >
            block[BLOCK_INDEX_W-1:BLOCK_HALF_W];
        block_high_eq_q[slot][band] <= newest_q[NEWEST_DELAY-1][band][BLOCK_INDEX_W-1:BLOCK_HALF_W] ==
            block[BLOCK_INDEX_W-1:BLOCK_HALF_W];
        block_valid_q[slot][band] <= newest_valid_q[NEWEST_DELAY-1][band];
        block_done_q[slot][band] <= block_valid_q[slot][band] &&
            (block_high_gt_q[slot][band] || (block_high_eq_q[slot][band] && block_low_ge_q[slot][band]));
      end
    end

    ahead_q <= tic.ahead;
  end

  // Padded to every band code, so the unused code reads zero
  logic [TIC_SLOTS-1:0][ (1<<BAND_W)-1:0] block_done_any;
  logic [TIC_SLOTS-1:0][NUM_CHANNELS-1:0] skip;

  always_comb begin
    for (int slot = 0; slot < TIC_SLOTS; slot++) begin
      block_done_any[slot] = (1 << BAND_W)'(block_done_q[slot]);
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        skip[slot][channel] = settled[slot] && ahead_q[channel] && !in_flight[channel] &&
            block_done_any[slot][tic.band[channel]];
      end
    end
  end

  // ==========================================================================
  // Pending and owed channels
  // ==========================================================================

  logic [TIC_SLOTS-1:0][NUM_CHANNELS-1:0] pending_next;
  logic [TIC_SLOTS-1:0][NUM_CHANNELS-1:0] owed_next;
  logic [TIC_SLOTS-1:0]                   missed_next;
  logic [TIC_SLOTS-1:0]                   latched_slot;

  // The lanes' channels, selected for the results of each slot. The stop
  // lane's bits are taken after the write-back lane of the same cycle.
  logic [TIC_SLOTS-1:0]                   resolve_pending;
  logic [TIC_SLOTS-1:0]                   resolve_clear;
  logic [TIC_SLOTS-1:0]                   stop_pending;

  always_comb begin
    logic [CH_W-1:0] resolve_channel;
    logic [CH_W-1:0] stop_channel;
    logic            same_channel;

    resolve_channel = CH_W'(apply_channel_q[LANE_RESOLVE]);
    stop_channel    = CH_W'(apply_channel_q[LANE_STOP]);
    same_channel    = apply_valid_q[LANE_RESOLVE] && (resolve_channel == stop_channel);

    for (int slot = 0; slot < TIC_SLOTS; slot++) begin
      resolve_pending[slot] = pending_q[slot][resolve_channel];
    end

    resolve_clear = '0;
    if (apply_latched_q) begin
      if (resolve_pending[oldest_q]) begin
        resolve_clear[oldest_q] = 1'b1;
      end else if (resolve_pending[!oldest_q]) begin
        resolve_clear[!oldest_q] = 1'b1;
      end
    end else begin
      resolve_clear = passed[LANE_RESOLVE];
    end

    for (int slot = 0; slot < TIC_SLOTS; slot++) begin
      stop_pending[slot] = pending_q[slot][stop_channel] && !skip[slot][stop_channel] &&
          !(same_channel && resolve_clear[slot]);
    end
  end

  // Each channel applies the two lanes from its own bits, so that no channel
  // select sits in front of the vectors. The selected bits above serve the
  // per-slot results.
  always_comb begin
    pending_next = pending_q & ~skip;
    owed_next    = owed_q;
    missed_next  = missed_q;
    latched_slot = '0;

    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      logic                 resolve_here;
      logic                 stop_here;
      logic [TIC_SLOTS-1:0] clear;

      resolve_here = apply_valid_q[LANE_RESOLVE] &&
          (CH_W'(apply_channel_q[LANE_RESOLVE]) == CH_W'(channel));
      stop_here = apply_valid_q[LANE_STOP] && (CH_W'(apply_channel_q[LANE_STOP]) == CH_W'(channel));

      // A latch belongs to the oldest TIC the channel is pending on. A block
      // that ends past a TIC sample without a latch started after it.
      clear = '0;
      if (apply_latched_q) begin
        if (pending_q[oldest_q][channel]) begin
          clear[oldest_q] = 1'b1;
        end else if (pending_q[!oldest_q][channel]) begin
          clear[!oldest_q] = 1'b1;
        end
      end else begin
        clear = passed[LANE_RESOLVE];
      end
      if (resolve_here) begin
        for (int slot = 0; slot < TIC_SLOTS; slot++) begin
          if (clear[slot]) begin
            pending_next[slot][channel] = 1'b0;
          end
        end
      end

      // A stop before the TIC sample owes a 'not latched' record
      if (stop_here) begin
        for (int slot = 0; slot < TIC_SLOTS; slot++) begin
          if (pending_next[slot][channel] && !passed[LANE_STOP][slot]) begin
            owed_next[slot][channel] = 1'b1;
          end
          pending_next[slot][channel] = 1'b0;
        end
      end
    end

    if (apply_valid_q[LANE_RESOLVE] && apply_latched_q) begin
      latched_slot = resolve_clear;
    end
    if (apply_valid_q[LANE_STOP]) begin
      missed_next = missed_q | (stop_pending & ~passed[LANE_STOP]);
    end

    if (owed_taken) begin
      owed_next[owed_slot][CH_W'(owed_channel)] = 1'b0;
    end
  end

  // ==========================================================================
  // Slot updates
  // ==========================================================================

  logic [TIC_SLOTS-1:0] received_low_q;
  logic [TIC_SLOTS-1:0] received_high_gt_q;
  logic [TIC_SLOTS-1:0] received_high_eq_q;

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < TIC_SLOTS; slot++) begin
      received_low_q[slot]     <= latest[HALF_W-1:0] >= count_q[slot][HALF_W-1:0];
      received_high_gt_q[slot] <= latest[COUNT_W-1:HALF_W] > count_q[slot][COUNT_W-1:HALF_W];
      received_high_eq_q[slot] <= latest[COUNT_W-1:HALF_W] == count_q[slot][COUNT_W-1:HALF_W];
    end
  end

  logic [TIC_SLOTS-1:0] done_mask;

  // Latch records out of each slot. The latch of this cycle's write-back is
  // added last, because it comes through a channel select.
  outstanding_t [TIC_SLOTS-1:0] taken_count;

  always_comb begin
    for (int slot = 0; slot < TIC_SLOTS; slot++) begin
      taken_count[slot] = outstanding_q[slot] -
            outstanding_t'(latch_taken && (latch_slot == TIC_SLOT_W'(slot)));
    end
  end

  assign done_mask = done_taken ? (TIC_SLOTS'(1) << done_slot) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q       <= '0;
      aborting_q    <= '0;
      missed_q      <= '0;
      received_q    <= '0;
      outstanding_q <= '0;
      written_q     <= '0;
      pending_q     <= '0;
      owed_q        <= '0;
      oldest_q      <= 1'b0;
      fresh_q       <= '0;
    end else if (restart) begin
      // Every TIC still pending is aborted, and completes at once. One whose
      // completion leaves in this cycle is done.
      valid_q       <= valid_q & ~done_mask;
      aborting_q    <= valid_q & ~done_mask;
      outstanding_q <= '0;
      pending_q     <= '0;
      owed_q        <= '0;
      if (done_taken) begin
        oldest_q <= !done_slot;
      end
    end else begin
      pending_q <= pending_next;
      owed_q    <= owed_next;
      missed_q  <= missed_next;

      for (int slot = 0; slot < TIC_SLOTS; slot++) begin
        fresh_q[slot] <= {fresh_q[slot][FRESH_CYCLES-2:0], 1'b1};
      end

      for (int slot = 0; slot < TIC_SLOTS; slot++) begin
        received_q[slot] <= valid_q[slot] && settled[slot] && (received_high_gt_q[slot] ||
            (received_high_eq_q[slot] && received_low_q[slot]));
        outstanding_q[slot] <= latched_slot[slot] ? taken_count[slot] + 1'b1 : taken_count[slot];
        if ((owed_taken && owed_slot == TIC_SLOT_W'(slot)) ||
            (latch_taken && latch_slot == TIC_SLOT_W'(slot))) begin
          written_q[slot] <= written_q[slot] + 1'b1;
        end
      end

      if (done_taken) begin
        valid_q[done_slot]    <= 1'b0;
        aborting_q[done_slot] <= 1'b0;
        oldest_q              <= !done_slot;
      end

      // The snapshot of active channels, held back by the skip next cycle
      if (set_valid) begin
        valid_q[set_slot]       <= 1'b1;
        count_q[set_slot]       <= set_count;
        number_q[set_slot]      <= set_number;
        missed_q[set_slot]      <= 1'b0;
        received_q[set_slot]    <= 1'b0;
        outstanding_q[set_slot] <= '0;
        written_q[set_slot]     <= '0;
        pending_q[set_slot]     <= tic.active;
        owed_q[set_slot]        <= '0;
        fresh_q[set_slot]       <= '0;
        if (!valid_q[!set_slot] || (done_taken && done_slot != set_slot)) begin
          oldest_q <= set_slot;
        end
      end
    end
  end

  // ==========================================================================
  // Completion
  // ==========================================================================

  logic [TIC_SLOTS-1:0] done_ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      done_ready_q <= '0;
    end else begin
      for (int slot = 0; slot < TIC_SLOTS; slot++) begin
        done_ready_q[slot] <= valid_q[slot] && !(done_taken && done_slot == TIC_SLOT_W'(slot)) &&
            (oldest_q == TIC_SLOT_W'(slot) || !valid_q[TIC_SLOTS-1-slot]) &&
            (aborting_q[slot] || (received_q[slot] && (pending_q[slot] == '0) &&
                                  (owed_q[slot] == '0) && (outstanding_q[slot] == '0)));
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign busy           = valid_q;
  assign live           = valid_q & ~aborting_q;
  assign slot_count     = count_q;
  assign slot_number    = number_q;
  assign owed           = owed_q;
  assign oldest         = oldest_q;
  assign done_ready     = done_ready_q;
  assign done_missed    = missed_q;
  assign done_aborted   = aborting_q;
  assign written        = written_q;

  assign tic.slot_valid = valid_q & ~aborting_q;
  assign tic.slot_count = count_q;
  assign tic.pending    = pending_q;

endmodule
