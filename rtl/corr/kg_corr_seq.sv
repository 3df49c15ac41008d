// ============================================================================
// kg_corr_seq.sv : pass sequencer of the correlator engine
// ============================================================================

module kg_corr_seq
  import kg_pkg::*;
  import kg_corr_pkg::*;
#(
    parameter int NUM_LANES    = 8,
    parameter int RECORD_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Jobs in the slots
    input logic         [SLOTS-1:0]                                       slot_ready,
    input chan_cfg_t    [SLOTS-1:0]                                       slot_cfg_q,
    input chan_state_t  [SLOTS-1:0]                                       slot_context_q,
    input chan_update_t [SLOTS-1:0]                                       slot_update_q,
    input logic         [SLOTS-1:0]                                       slot_start_q,
    input logic         [SLOTS-1:0]                                       boundary_inside,
    input logic         [SLOTS-1:0]                                       boundary_at_end,
    input logic         [SLOTS-1:0]                                       stop_inside,
    input logic         [SLOTS-1:0]                                       tic_inside,
    input logic         [SLOTS-1:0][BLOCK_OFFSET_W-1:0]                   job_first,
    input logic         [SLOTS-1:0][BLOCK_OFFSET_W-1:0]                   job_end,
    input logic         [SLOTS-1:0][BLOCK_OFFSET_W-1:0]                   job_boundary,
    input logic         [SLOTS-1:0][BLOCK_OFFSET_W-1:0]                   job_tic,
    input logic         [SLOTS-1:0][              39:0]                   job_last_sample,
    input logic         [SLOTS-1:0][       INDEX_W-1:0]                   job_end_sample,
    input logic         [SLOTS-1:0][       INDEX_W-1:0]                   job_boundary_sample,
    input logic         [SLOTS-1:0]                                       start_update_q,
    input logic         [SLOTS-1:0]                                       start_stop_q,
    input logic         [SLOTS-1:0]                                       start_slew_q,
    input logic         [SLOTS-1:0]                                       mid_update_q,
    input logic         [SLOTS-1:0][              31:0]                   new_code_rate,
    input logic         [SLOTS-1:0][              31:0]                   new_carrier_rate,
    input logic         [SLOTS-1:0][   TAP_OFFSETS-1:0][TAP_OFFSET_W-1:0] new_taps,

    // Replica windows
    input logic [SLOTS-1:0][WINDOWS-1:0][CHIPS_W-1:0] chips_available,

    // Ring words and their slot check
    input  logic                                         word_valid,
    output logic                                         word_ready,
    input  logic [WORD_W-1:0]                            word_data,
    input  logic [ SLOTS-1:0]                            slot_bad,
    input  logic [ SLOTS-1:0][BLOCK_SHIFT-LANE_BITS-1:0] slot_bad_word,
    input  logic                                         record_pop,

    // Passes
    output logic  issue_valid_q,
    output pass_t issue_q,
    output logic  run_slot_q,
    output logic  run_take,
    output logic  run_finish,

    // Record and write-back fields of each job
    output logic    [SLOTS-1:0][       EPOCH_W-1:0] dump_epoch_q,
    output logic    [SLOTS-1:0][SAMPLE_COUNT_W-1:0] dump_count_q,
    output logic    [SLOTS-1:0][              39:0] dump_last_q,
    output logic    [SLOTS-1:0][               7:0] dump_flags_q,
    output logic    [SLOTS-1:0][       EPOCH_W-1:0] tic_epoch_q,
    output logic    [SLOTS-1:0][              31:0] tic_code_rate_q,
    output logic    [SLOTS-1:0][              31:0] tic_carrier_rate_q,
    output logic    [SLOTS-1:0]                     tic_latched_q,
    output logic    [SLOTS-1:0]                     boundary_seen_q,
    output result_t [SLOTS-1:0]                     result_q,
    output logic    [SLOTS-1:0]                     result_used_q,
    output logic    [SLOTS-1:0]                     result_stopped_q
);

  localparam int RECORD_COUNT_W = $clog2(RECORD_DEPTH + 1);
  localparam logic [BLOCK_OFFSET_W-1:0] LANE_MASK = BLOCK_OFFSET_W'(NUM_LANES - 1);
  localparam logic [BLOCK_OFFSET_W-1:0] WORD_MASK = BLOCK_OFFSET_W'(LANES_PER_WORD - 1);

  typedef enum logic [2:0] {
    RUN_IDLE   = 3'd0,
    RUN_LOAD   = 3'd1,
    RUN_START  = 3'd2,  // update at the start sample
    RUN_PASSES = 3'd3,
    RUN_END    = 3'd4
  } run_state_e;

  run_state_e                        run_state_q;
  logic         [BLOCK_OFFSET_W-1:0] position_q;
  logic                              boundary_done_q;
  logic                              boundary_kept_q;
  logic                              tic_done_q;
  logic         [       EPOCH_W-1:0] epoch_q;
  logic         [SAMPLE_COUNT_W-1:0] count_q;
  logic         [  LANE_FIELD_W-1:0] count_pending_q;
  logic         [               7:0] flags_q;
  logic                              rate_new_q;
  logic                              lengthened_q;
  logic                              update_used_q;
  logic                              slewed_q;
  logic         [RECORD_COUNT_W-1:0] records_reserved_q;

  chan_cfg_t                         run_cfg;
  chan_state_t                       run_context;
  chan_update_t                      run_update;
  logic         [BLOCK_OFFSET_W-1:0] group_start;
  logic         [BLOCK_OFFSET_W-1:0] group_end;
  logic         [BLOCK_OFFSET_W-1:0] word_end;
  logic         [BLOCK_OFFSET_W-1:0] pass_end;
  logic                              memory_code;
  logic                              chips_ready;
  logic                              record_room;
  logic                              record_reserve;
  logic                              at_boundary;
  logic                              boundary_alone;
  logic                              boundary_issue;
  logic                              at_tic;
  logic                              at_end;
  logic                              lanes_go;
  logic         [       CHIPS_W-1:0] chips_available_run;
  logic         [               7:0] update_flags;
  logic                              dump_allowed;
  logic                              slew_cut;

  assign run_cfg = slot_cfg_q[run_slot_q];
  assign run_context = slot_context_q[run_slot_q];
  assign run_update = slot_update_q[run_slot_q];
  assign memory_code = run_cfg.pilot.memory || (run_cfg.data.memory && run_cfg.data_enable);
  assign record_room = (records_reserved_q < RECORD_COUNT_W'(RECORD_DEPTH));

  // Passes after the slew read the slewed window. That window gives no chip
  // before the slewed pass, and the job is not ready until its queue holds
  // far more than eight passes need, so the slewed pass is tested on the
  // running window like the passes before it.
  assign chips_available_run = chips_available[run_slot_q][slewed_q];
  assign chips_ready = !memory_code || (chips_available_run >= CHIPS_W'(MEMORY_CHIPS_NEEDED));

  assign group_start = position_q & ~LANE_MASK;
  assign group_end = group_start + BLOCK_OFFSET_W'(NUM_LANES);
  assign word_end = (position_q & ~WORD_MASK) + BLOCK_OFFSET_W'(LANES_PER_WORD);

  assign at_boundary = boundary_inside[run_slot_q] && !boundary_done_q &&
      (position_q == job_boundary[run_slot_q]);
  assign at_tic = tic_inside[run_slot_q] && !tic_done_q && (position_q == job_tic[run_slot_q]);
  assign at_end = (position_q == job_end[run_slot_q]);

  // An epoch end is applied by the lane pass that starts at the boundary.
  // It takes a pass of its own at the job end, a stop included, and before
  // a TIC on the boundary sample (the latch sees the new epoch).
  assign boundary_alone = at_boundary && (boundary_at_end[run_slot_q] || at_tic);

  // A slewed pass over a whole group of eight could move the code five
  // chips with the slew fraction, one more than the window shifts. It stops
  // before the last lane, which is then taken by a pass of its own.
  assign slew_cut = (NUM_LANES == LANES_PER_WORD) && at_boundary && mid_update_q[run_slot_q] &&
      run_update.slew_valid && !stop_inside[run_slot_q] && (position_q == group_start);

  // The pass ends at the group end or at the next event inside the group.
  // The candidates are compared side by side.
  logic boundary_ahead;
  logic tic_ahead;

  assign boundary_ahead = boundary_inside[run_slot_q] && !boundary_done_q &&
      (job_boundary[run_slot_q] > position_q) && (job_boundary[run_slot_q] < group_end) &&
      (job_boundary[run_slot_q] < job_end[run_slot_q]);
  assign tic_ahead = tic_inside[run_slot_q] && !tic_done_q && (job_tic[run_slot_q] > position_q) &&
      (job_tic[run_slot_q] < group_end) && (job_tic[run_slot_q] < job_end[run_slot_q]);

  always_comb begin
    if (boundary_ahead && (!tic_ahead || (job_boundary[run_slot_q] <= job_tic[run_slot_q]))) begin
      pass_end = job_boundary[run_slot_q];
    end else if (tic_ahead) begin
      pass_end = job_tic[run_slot_q];
    end else if (slew_cut) begin
      pass_end = group_end - 1'b1;
    end else if (job_end[run_slot_q] < group_end) begin
      pass_end = job_end[run_slot_q];
    end else begin
      pass_end = group_end;
    end
  end

  // Dump flags that an update gives the epoch it starts
  always_comb begin
    update_flags = '0;
    update_flags[FLAG_SLEW] = run_update.slew_valid;
    update_flags[FLAG_RATE] = run_update.code_rate_valid || run_update.carrier_rate_valid;
    update_flags[FLAG_LOOP] = run_update.loop_valid &&
        (run_update.code_rate_valid || run_update.carrier_rate_valid);
  end

  assign lanes_go = (run_state_q == RUN_PASSES) && !boundary_alone && !at_tic && !at_end &&
      word_valid && chips_ready && (!at_boundary || record_room || !dump_allowed);

  // The pass takes the word when it ends at the word end or at the job end,
  // which is when no boundary or TIC falls inside the group
  assign word_ready = lanes_go && !boundary_ahead && !tic_ahead && !slew_cut &&
      ((group_end == word_end) || (job_end[run_slot_q] <= group_end));

  assign run_take = (run_state_q == RUN_IDLE) && slot_ready[run_slot_q] && !clear;
  assign run_finish  = (run_state_q == RUN_END) ||
      ((run_state_q == RUN_PASSES) && !at_boundary && !at_tic && at_end);

  assign boundary_issue = at_boundary &&
      (boundary_alone ? ((run_state_q == RUN_PASSES) && (record_room || !dump_allowed)) : lanes_go);

  // Room is taken when the pass is chosen, so two record passes in a row
  // cannot both count on the last free entry.
  assign record_reserve = (boundary_issue && dump_allowed) ||
      ((run_state_q == RUN_PASSES) && record_room && !at_boundary && at_tic);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      records_reserved_q <= '0;
    end else begin
      records_reserved_q <= records_reserved_q + RECORD_COUNT_W'(record_reserve) -
          RECORD_COUNT_W'(record_pop);
    end
  end

  // Per-job records kept until the pass that uses them leaves the pipeline

  logic [              39:0] last_sample;
  logic [       INDEX_W-1:0] end_sample;
  logic [       INDEX_W-1:0] boundary_sample;
  logic [       INDEX_W-1:0] resume_sample;
  logic [       EPOCH_W-1:0] resume_epoch;
  logic [SAMPLE_COUNT_W-1:0] resume_count;
  logic                      boundary_lost;

  assign last_sample = job_last_sample[run_slot_q];
  assign end_sample = job_end_sample[run_slot_q];
  assign boundary_sample = job_boundary_sample[run_slot_q];
  assign boundary_lost = slot_bad[run_slot_q] &&
      (slot_bad_word[run_slot_q] <= 7'((job_boundary[run_slot_q] - 1'b1) >> LANE_BITS));
  assign dump_allowed = !boundary_lost;

  // After a failed slot check the job hands back the position after the last
  // epoch it finished, so that the stop record names the epoch in progress.
  // The words of an epoch are checked before the boundary pass, and every
  // word of the job before its end pass. The sample count handed back is the
  // one at that position, because the stop path subtracts it from a mid-block
  // position to find the first sample of the epoch.
  always_comb begin
    resume_sample = end_sample;
    resume_epoch  = epoch_q;
    resume_count  = count_q + SAMPLE_COUNT_W'(count_pending_q);
    if (slot_bad[run_slot_q]) begin
      if (boundary_kept_q) begin
        resume_sample = boundary_sample;
        resume_count  = '0;
      end else begin
        resume_sample = run_context.next_sample;
        resume_epoch  = run_context.epoch;
        resume_count  = run_context.sample_count;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      run_state_q   <= RUN_IDLE;
      run_slot_q    <= 1'b0;
      issue_valid_q <= 1'b0;
    end else begin
      issue_valid_q <= 1'b0;

      case (run_state_q)
        RUN_IDLE: begin
          if (run_take) begin
            run_state_q <= RUN_LOAD;
          end
        end

        RUN_LOAD: begin
          issue_valid_q <= 1'b1;
          if (start_stop_q[run_slot_q]) begin
            run_state_q <= RUN_END;
          end else if (start_update_q[run_slot_q]) begin
            run_state_q <= RUN_START;
          end else begin
            run_state_q <= RUN_PASSES;
          end
        end

        RUN_START: begin
          issue_valid_q <= 1'b1;
          run_state_q   <= RUN_PASSES;
        end

        RUN_PASSES: begin
          if (boundary_alone) begin
            if (record_room || !dump_allowed) begin
              issue_valid_q <= 1'b1;
              if (stop_inside[run_slot_q]) begin
                run_state_q <= RUN_END;
              end
            end
          end else if (at_tic) begin
            if (record_room) begin
              issue_valid_q <= 1'b1;
            end
          end else if (at_end) begin
            issue_valid_q <= 1'b1;
            run_state_q   <= RUN_IDLE;
            run_slot_q    <= !run_slot_q;
          end else if (lanes_go) begin
            issue_valid_q <= 1'b1;
          end
        end

        RUN_END: begin
          issue_valid_q <= 1'b1;
          run_state_q   <= RUN_IDLE;
          run_slot_q    <= !run_slot_q;
        end

        default: run_state_q <= RUN_IDLE;
      endcase
    end
  end

  // Pass contents and job bookkeeping
  always_ff @(posedge clk) begin
    issue_q.slot        <= run_slot_q;
    issue_q.rate_new    <= rate_new_q;
    issue_q.first_lane  <= '0;
    issue_q.end_lane    <= '0;
    issue_q.dump        <= 1'b0;
    issue_q.slew        <= 1'b0;
    issue_q.epoch_start <= 1'b0;
    issue_q.group       <= (NUM_LANES < LANES_PER_WORD) ? position_q[2] : 1'b0;
    issue_q.word        <= word_data;
    issue_q.op          <= OP_CAPTURE;

    // The lanes of a pass join the epoch count one cycle after the pass
    count_q             <= count_q + SAMPLE_COUNT_W'(count_pending_q);
    count_pending_q     <= '0;

    case (run_state_q)
      RUN_IDLE: begin
        position_q      <= job_first[run_slot_q];
        boundary_done_q <= 1'b0;
        boundary_kept_q <= 1'b0;
        tic_done_q      <= 1'b0;
        epoch_q         <= run_context.epoch;
        count_q         <= run_context.sample_count;
        flags_q         <= slot_start_q[run_slot_q] ? 8'(1 << FLAG_FIRST) : run_context.flags;
        rate_new_q      <= 1'b0;
        lengthened_q    <= run_context.lengthened;
        update_used_q   <= 1'b0;
        slewed_q        <= 1'b0;
        if (run_take) begin
          tic_latched_q[run_slot_q]   <= 1'b0;
          boundary_seen_q[run_slot_q] <= 1'b0;
        end
      end

      RUN_LOAD: begin
        issue_q.op <= OP_LOAD;
      end

      RUN_START: begin
        issue_q.op       <= OP_BOUNDARY;
        issue_q.slew     <= start_slew_q[run_slot_q];
        issue_q.rate_new <= 1'b1;
        rate_new_q       <= 1'b1;
        update_used_q    <= 1'b1;
        flags_q          <= flags_q | update_flags;
        if (start_slew_q[run_slot_q]) begin
          lengthened_q <= run_update.slew_lengthened;
          slewed_q     <= 1'b1;
        end
      end

      RUN_PASSES: begin
        if (boundary_issue) begin
          issue_q.dump <= dump_allowed;
          issue_q.epoch_start <= 1'b1;
          boundary_done_q <= 1'b1;
          boundary_kept_q <= !boundary_lost;
          boundary_seen_q[run_slot_q] <= 1'b1;
          dump_epoch_q[run_slot_q] <= epoch_q;
          dump_count_q[run_slot_q] <= count_q + SAMPLE_COUNT_W'(count_pending_q);
          dump_last_q[run_slot_q] <= last_sample;
          dump_flags_q[run_slot_q] <= flags_q |
              (stop_inside[run_slot_q] ? 8'(1 << FLAG_FINAL) : 8'd0) |
              (run_cfg.dump_enable ? 8'd0 : 8'(1 << FLAG_RING_OFF));
          epoch_q <= epoch_q + 1'b1;
          count_q <= '0;
          if (mid_update_q[run_slot_q] && !stop_inside[run_slot_q]) begin
            issue_q.slew     <= run_update.slew_valid;
            slewed_q         <= run_update.slew_valid;
            issue_q.rate_new <= 1'b1;
            rate_new_q       <= 1'b1;
            flags_q          <= update_flags;
            lengthened_q     <= run_update.slew_valid && run_update.slew_lengthened;
          end else begin
            flags_q      <= '0;
            lengthened_q <= 1'b0;
          end
          if (mid_update_q[run_slot_q]) begin
            update_used_q <= 1'b1;
          end
        end

        // Nothing moves on until the dump has a place in the record queue
        if (boundary_alone) begin
          if (record_room || !dump_allowed) begin
            issue_q.op <= OP_BOUNDARY;
          end
        end else if (at_tic) begin
          issue_q.op <= OP_CAPTURE;
          tic_done_q <= tic_done_q | record_room;
          tic_latched_q[run_slot_q] <= tic_latched_q[run_slot_q] | record_room;
          tic_epoch_q[run_slot_q] <= epoch_q;
          tic_code_rate_q[run_slot_q] <= rate_new_q ? new_code_rate[run_slot_q] : run_context.code_rate;
          tic_carrier_rate_q[run_slot_q]  <= rate_new_q ? new_carrier_rate[run_slot_q] :
              run_context.carrier_rate;
        end else if (at_end) begin
          issue_q.op <= OP_END;
        end else if (lanes_go) begin
          issue_q.op         <= OP_LANES;
          issue_q.first_lane <= LANE_FIELD_W'(position_q - group_start);
          issue_q.end_lane   <= LANE_FIELD_W'(pass_end - group_start);
          position_q         <= pass_end;
          count_pending_q    <= LANE_FIELD_W'(pass_end - position_q);
        end
      end

      RUN_END: begin
        issue_q.op <= OP_END;
      end

      default: ;
    endcase

    // Write-back fields known when the job ends
    if (run_finish) begin
      result_q[run_slot_q].next_sample <= resume_sample;
      result_q[run_slot_q].epoch <= resume_epoch;
      result_q[run_slot_q].lengthened <= lengthened_q;
      result_q[run_slot_q].code_rate <= rate_new_q ? new_code_rate[run_slot_q] : run_context.code_rate;
      result_q[run_slot_q].carrier_rate <= rate_new_q ? new_carrier_rate[run_slot_q] :
          run_context.carrier_rate;
      result_q[run_slot_q].tap_offsets <= rate_new_q ? new_taps[run_slot_q] : run_context.tap_offsets;
      result_q[run_slot_q].sample_count <= resume_count;
      result_q[run_slot_q].flags <= flags_q;
      result_used_q[run_slot_q] <= update_used_q || start_update_q[run_slot_q];
      result_stopped_q[run_slot_q] <= start_stop_q[run_slot_q] || stop_inside[run_slot_q];
    end
  end

  // Fields of the job that other units read
  logic unused_fields;
  assign unused_fields = ^{run_cfg, run_context, run_update};

endmodule
