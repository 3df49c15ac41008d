// ============================================================================
// kg_corr_checker.sv : correlator engine assertions
// ============================================================================

module kg_corr_checker
  import kg_pkg::*;
  import kg_corr_pkg::*;
#(
    parameter int NUM_LANES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic restart,

    input logic                 dispatch_valid,
    input logic                 dispatch_ready,
    input logic [CHANNEL_W-1:0] dispatch_channel,
    input logic [  EPOCH_W-1:0] dispatch_epoch,

    input logic                 writeback_valid,
    input logic                 writeback_ready,
    input logic [CHANNEL_W-1:0] writeback_channel,
    input logic                 writeback_stopped,

    input logic                           dumps_valid,
    input logic                           dumps_ready,
    input logic [RECORD_BEATS*BEAT_W-1:0] dumps_data,

    input logic                        ring_valid,
    input logic                        ring_ready,
    input logic [RING_WORD_ADDR_W-1:0] ring_word,
    input logic                        ring_reading,
    input logic                        codemem_valid,

    // Sequencer
    input logic                                           run_take,
    input logic                                           run_finish,
    input logic                                           lanes_go,
    input logic                                           lanes_open_epoch,
    input logic                                           run_slot,
    input logic  [BLOCK_OFFSET_W-1:0]                     position,
    input logic  [BLOCK_OFFSET_W-1:0]                     pass_end,
    input logic  [BLOCK_OFFSET_W-1:0]                     word_end,
    input logic                                           word_ready,
    input logic  [         SLOTS-1:0][BLOCK_OFFSET_W-1:0] job_first,
    input logic  [         SLOTS-1:0][BLOCK_OFFSET_W-1:0] job_end,
    input logic                                           issue_valid,
    input pass_t                                          issue,
    input logic  [SAMPLE_COUNT_W-1:0]                     count,
    input logic  [         SLOTS-1:0]                     slot_empty,
    input logic                                           busy,

    // Replica loads
    input logic                   replica_load,
    input logic                   replica_load_slot,
    input logic                   load_slewed,
    input logic [      SLOTS-1:0] slew_reduced,
    input logic [SECONDARY_W-1:0] slewed_pilot_secondary,
    input logic [SECONDARY_W-1:0] slewed_data_secondary,
    input logic [            7:0] pilot_secondary_length,
    input logic [            7:0] data_secondary_length
);

  // ==========================================================================
  // Reset and handshakes
  // ==========================================================================

  a_no_record_in_reset :
  assert property (@(posedge clk) !rst_n |-> !dumps_valid && !writeback_valid && !dispatch_ready);

  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
                   dumps_valid && !dumps_ready |=> dumps_valid && $stable(
      dumps_data
  ));

  a_writeback_held :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
                   writeback_valid && !writeback_ready |=> writeback_valid && $stable(
      writeback_channel
  ));

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) busy == (slot_empty != '1));

  // ==========================================================================
  // One write-back per dispatch, in dispatch order
  // ==========================================================================

  logic [SLOTS-1:0][CHANNEL_W-1:0] held_channel_q;
  logic [      1:0]                held_count_q;
  logic                            held_head_q;
  logic                            accepted;
  logic                            returned;

  assign accepted = dispatch_valid && dispatch_ready;
  assign returned = writeback_valid && writeback_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      held_count_q <= '0;
      held_head_q  <= 1'b0;
    end else begin
      held_count_q <= held_count_q + 2'(accepted) - 2'(returned);
      if (accepted) begin
        held_channel_q[held_head_q^held_count_q[0]] <= dispatch_channel;
      end
      if (returned) begin
        held_head_q <= !held_head_q;
      end
    end
  end

  a_writeback_has_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
                   returned |-> (held_count_q != '0) && (writeback_channel == held_channel_q[held_head_q]));

  a_at_most_two_jobs :
  assert property (@(posedge clk) disable iff (!rst_n || restart) held_count_q <= 2'(SLOTS));

  // ==========================================================================
  // Samples of a job correlated once each and in order
  // ==========================================================================

  logic [BLOCK_OFFSET_W-1:0] next_sample_q;
  logic                      job_running_q;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      job_running_q <= 1'b0;
    end else begin
      if (run_take) begin
        job_running_q <= 1'b1;
        next_sample_q <= job_first[run_slot];
      end
      if (lanes_go) begin
        next_sample_q <= pass_end;
      end
      if (run_finish) begin
        job_running_q <= 1'b0;
      end
    end
  end

  a_lanes_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
                   lanes_go |-> job_running_q && (position == next_sample_q) && (pass_end > position));

  // The sequencer decides the word take from compares of its own
  a_word_taken_at_pass_end :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
                   word_ready == (lanes_go && ((pass_end == word_end) || (pass_end == job_end[run_slot]))));

  a_job_ends_at_its_end :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
                   run_finish && !writeback_stopped |-> (position == job_end[run_slot]) ||
                   (job_end[run_slot] == job_first[run_slot]));

  a_pass_lanes :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
                   issue_valid && (issue.op == OP_LANES) |->
                   (issue.first_lane < issue.end_lane) &&
                   (issue.end_lane <= LANE_FIELD_W'(NUM_LANES)));

  // The epoch sample count grows by exactly the lanes of each pass, and a
  // pass that opens an epoch starts it from its own lanes
  logic [SAMPLE_COUNT_W-1:0] count_q;
  logic                      count_known_q;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      count_known_q <= 1'b0;
    end else begin
      count_q       <= (lanes_open_epoch ? '0 : count) +
          (lanes_go ? SAMPLE_COUNT_W'(pass_end - position) : '0);
      count_known_q <= lanes_go;
    end
  end

  a_count_follows_lanes :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
                   count_known_q |-> (count == count_q));

  // ==========================================================================
  // Dumps of a job in epoch order
  // ==========================================================================

  // A channel has at most one job in the engines, and its dumps leave before
  // its write-back. The dumps of a job therefore carry consecutive epochs from
  // the epoch in progress in the context it was given. Order across jobs is
  // checked per channel at the scheduler, which sees every engine and the
  // channel-stop records that end a run.
  logic [CHANNELS_MAX-1:0][EPOCH_W-1:0] next_epoch_q;
  logic [   CHANNEL_W-1:0]              record_channel;
  logic [     EPOCH_W-1:0]              record_epoch;
  logic                                 dump_taken;

  assign record_channel = dumps_data[12:6];
  assign record_epoch   = dumps_data[63:32];
  assign dump_taken     = dumps_valid && dumps_ready && (dumps_data[3:0] == REC_DUMP);

  always_ff @(posedge clk) begin
    if (accepted) begin
      next_epoch_q[dispatch_channel] <= dispatch_epoch;
    end
    if (dump_taken) begin
      next_epoch_q[record_channel] <= record_epoch + 1'b1;
    end
  end

  a_dump_epoch_order :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
                   dump_taken |-> (record_epoch == next_epoch_q[record_channel]));

  // ==========================================================================
  // Ring requests in block order
  // ==========================================================================

  logic [RING_WORD_ADDR_W-1:0] last_word_q;
  logic                        reading_q;
  logic                        new_job_q;
  logic                        requested_q;
  logic                        ring_take;

  assign ring_take = ring_valid && ring_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      requested_q <= 1'b0;
      reading_q   <= 1'b0;
      new_job_q   <= 1'b0;
    end else begin
      reading_q <= ring_reading;
      if (ring_reading && !reading_q) begin
        new_job_q <= 1'b1;
      end
      if (ring_take) begin
        requested_q <= 1'b1;
        last_word_q <= ring_word;
        new_job_q   <= 1'b0;
      end
    end
  end

  // Within a job the words follow each other in one block slot
  a_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
                   ring_take && requested_q && !new_job_q && !(ring_reading && !reading_q) |->
                   (ring_word == last_word_q + 1'b1));

  a_ring_stable :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
                   ring_valid && !ring_ready |=> ring_valid && $stable(
      ring_word
  ));

  logic unused_issue;
  assign unused_issue = ^issue;

  // ==========================================================================
  // Slewed window
  // ==========================================================================

  // The secondary indices of the slewed window come from a reduction in the
  // job preparation, which must be finished and in range when it is loaded
  a_slew_secondary_reduced :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
                   replica_load && load_slewed |-> slew_reduced[replica_load_slot] &&
      (8'(slewed_pilot_secondary) < pilot_secondary_length) &&
      (8'(slewed_data_secondary) < data_secondary_length));

  // An epoch spans at least a block, so a job has at most one slewed pass
  logic slewed_pass_q;

  always_ff @(posedge clk) begin
    if (!rst_n || restart || run_take) begin
      slewed_pass_q <= 1'b0;
    end else if (issue_valid && issue.slew) begin
      slewed_pass_q <= 1'b1;
    end
  end

  a_one_slew_per_job :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
                   issue_valid && issue.slew |-> !slewed_pass_q);

  // ==========================================================================
  // Quiet in reset
  // ==========================================================================

  a_codemem_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !codemem_valid)
  else $error("kg_corr_checker: code-memory request in reset");

endmodule
