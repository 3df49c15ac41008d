// ============================================================================
// kg_time_slots_checker.sv : assertions on the TIC slots
// ============================================================================

module kg_time_slots_checker
  import kg_pkg::*;
  import kg_time_pkg::*;
#(
    parameter int NUM_CHANNELS = 128
) (
    input logic clk,
    input logic rst_n,
    input logic restart_early,
    input logic restart,

    input logic                                         set_valid,
    input logic [TIC_SLOT_W-1:0]                        set_slot,
    input logic [ TIC_SLOTS-1:0]                        valid_q,
    input logic [ TIC_SLOTS-1:0]                        aborting_q,
    input logic [ TIC_SLOTS-1:0][     NUM_CHANNELS-1:0] pending_q,
    input logic [ TIC_SLOTS-1:0][     NUM_CHANNELS-1:0] owed_q,
    input logic [ TIC_SLOTS-1:0][TIC_OUTSTANDING_W-1:0] outstanding_q,
    input logic                                         oldest_q,
    input logic                                         owed_taken,
    input logic [TIC_SLOT_W-1:0]                        owed_slot,
    input logic                                         latch_taken,
    input logic [TIC_SLOT_W-1:0]                        latch_slot,
    input logic                                         done_taken,
    input logic [TIC_SLOT_W-1:0]                        done_slot,

    // Skip of late starters and the write-backs after it
    input logic [   TIC_SLOTS-1:0][NUM_CHANNELS-1:0] skip,
    input logic [   TIC_SLOTS-1:0][     COUNT_W-1:0] count_q,
    input logic [NUM_CHANNELS-1:0][      BAND_W-1:0] band,
    input logic                                      resolve_valid,
    input logic [   CHANNEL_W-1:0]                   resolve_channel,
    input logic [     INDEX_W-1:0]                   resolve_next,
    input logic [NUM_CHANNELS-1:0]                   active,
    input logic                                      stop_valid,
    input logic [   CHANNEL_W-1:0]                   stop_channel
);

  localparam int CH_W = $clog2(NUM_CHANNELS);

  function automatic logic [BLOCK_INDEX_W-1:0] tic_block(input logic [COUNT_W-1:0] count,
                                                         input logic [BAND_W-1:0] sub_band);
    return BLOCK_INDEX_W'((count >> decim_shift(band_e'(sub_band))) >> BLOCK_SHIFT);
  endfunction

  a_set_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    set_valid |-> !valid_q[set_slot] && !restart);

  a_done_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_taken |-> valid_q[done_slot] && (oldest_q == done_slot || !valid_q[!done_slot]));

  // A TIC completes only when every pending channel has its record out
  a_done_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_taken && !aborting_q[done_slot] |->
      pending_q[done_slot] == '0 && owed_q[done_slot] == '0 && outstanding_q[done_slot] == '0);

  a_owed_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    owed_taken |-> valid_q[owed_slot] && owed_q[owed_slot] != '0);

  a_latch_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    latch_taken |-> valid_q[latch_slot] && !aborting_q[latch_slot]);

  // The skip reads a ring view older than the scheduler's. A channel it
  // takes out of a TIC was then waiting for a block after the TIC block, so
  // its next write-back covers a later block. The watch ends at that
  // write-back or at a stop.
  logic [ NUM_CHANNELS-1:0]                    watched_q;
  logic [ NUM_CHANNELS-1:0][BLOCK_INDEX_W-1:0] watched_block_q;
  logic [BLOCK_INDEX_W-1:0]                    resolve_block;

  assign resolve_block = BLOCK_INDEX_W'((resolve_next - 1'b1) >> BLOCK_SHIFT);

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      watched_q <= '0;
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        logic                     keep;
        logic [BLOCK_INDEX_W-1:0] block;
        logic [BLOCK_INDEX_W-1:0] skipped_block;

        keep = watched_q[channel]
            && !(resolve_valid && CH_W'(resolve_channel) == CH_W'(channel))
            && !(stop_valid && CH_W'(stop_channel) == CH_W'(channel));
        block = keep ? watched_block_q[channel] : '0;
        for (int slot = 0; slot < TIC_SLOTS; slot++) begin
          if (skip[slot][channel] && pending_q[slot][channel]) begin
            skipped_block = tic_block(count_q[slot], band[channel]);
            if (!keep || skipped_block > block) begin
              block = skipped_block;
            end
            keep = 1'b1;
          end
        end
        watched_q[channel]       <= keep;
        watched_block_q[channel] <= block;
      end
    end
  end

  a_skip_after_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && !restart && resolve_valid && watched_q[CH_W'(resolve_channel)]
    |-> resolve_block > watched_block_q[CH_W'(resolve_channel)]);

  // A channel leaves a TIC by a write-back, a skip or a stop, so one that
  // is pending must be active or have its stop on the way. The stop clears
  // the slots two cycles after its report, and a channel whose START the
  // configuration checks refused leaves active a cycle after that report.
  // A restart can drop channels from active a cycle before it reaches the
  // slots.
  logic [NUM_CHANNELS-1:0]                stop_seen;
  logic [             1:0]                stop_valid_q;
  logic [             1:0][CHANNEL_W-1:0] stop_channel_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_valid_q <= '0;
    end else begin
      stop_valid_q <= {stop_valid_q[0], stop_valid};
    end
    stop_channel_q <= {stop_channel_q[0], stop_channel};
  end

  always_comb begin
    stop_seen = '0;
    if (stop_valid) begin
      stop_seen[CH_W'(stop_channel)] = 1'b1;
    end
    for (int stage = 0; stage < 2; stage++) begin
      if (stop_valid_q[stage]) begin
        stop_seen[CH_W'(stop_channel_q[stage])] = 1'b1;
      end
    end
  end

  for (genvar slot = 0; slot < TIC_SLOTS; slot++) begin : gen_slot
    a_pending_active :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !restart && !restart_early |-> (pending_q[slot] & ~active & ~stop_seen) == '0);

    a_idle_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
      !valid_q[slot] || aborting_q[slot] |-> pending_q[slot] == '0 && owed_q[slot] == '0);

    a_owed_not_pending :
    assert property (@(posedge clk) disable iff (!rst_n) (owed_q[slot] & pending_q[slot]) == '0);

    // Records can come before their write-backs, never more of them than
    // there are channels
    a_outstanding_bound :
    assert property (@(posedge clk) disable iff (!rst_n) $signed(
        outstanding_q[slot]
    ) >= -$signed(
        TIC_OUTSTANDING_W'(NUM_CHANNELS)
    ) && $signed(
        outstanding_q[slot]
    ) <= $signed(
        TIC_OUTSTANDING_W'(NUM_CHANNELS)
    ));
  end

endmodule
