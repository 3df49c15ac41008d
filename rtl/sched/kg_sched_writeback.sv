// ============================================================================
// kg_sched_writeback.sv : write-back arbitration and follow-up requests
// ============================================================================

module kg_sched_writeback
  import kg_pkg::*;
  import kg_sched_pkg::*;
#(
    parameter int NUM_CHANNELS = 128,
    parameter int NUM_ENGINES  = 2
) (
    input logic clk,
    input logic rst_n,

    input logic take_enable,

    kg_if_writeback.scheduler writeback[NUM_ENGINES],

    input logic       [ NUM_ENGINES-1:0][EPOCH_W-1:0] engine_epoch,
    input logic       [ NUM_ENGINES-1:0][EPOCH_W-1:0] engine_next_epoch,
    input logic       [ NUM_ENGINES-1:0]              engine_mode_valid,
    input loop_mode_e [ NUM_ENGINES-1:0]              engine_mode,
    input loop_mode_e [NUM_CHANNELS-1:0]              channel_mode,
    input logic       [ NUM_ENGINES-1:0][        1:0] engine_rate_command,

    output logic                           taken,
    output logic           [CHANNEL_W-1:0] channel,
    output chan_state_t                    state,
    output logic                           boundary,
    output logic                           stopped,
    output logic                           overrun,
    output logic                           reread,
    output loop_mode_e                     mode_after,
    output logic                           epoch_began,
    output logic           [          1:0] rate_command,
    output logic                           applied_ahead,
    output logic                           request,
    output stage_request_e                 request_kind,
    output logic           [  EPOCH_W-1:0] request_epoch
);

  localparam int CH_W = $clog2(NUM_CHANNELS);
  localparam int ENGINE_INDEX_W = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1;

  // ==========================================================================
  // Engine ports
  // ==========================================================================

  logic        [NUM_ENGINES-1:0]                writeback_valid;
  logic        [NUM_ENGINES-1:0]                writeback_ready;
  logic        [NUM_ENGINES-1:0][CHANNEL_W-1:0] writeback_channel;
  chan_state_t [NUM_ENGINES-1:0]                writeback_state;
  logic        [NUM_ENGINES-1:0]                writeback_boundary;
  logic        [NUM_ENGINES-1:0]                writeback_update_used;
  logic        [NUM_ENGINES-1:0]                writeback_stopped;
  logic        [NUM_ENGINES-1:0]                writeback_overrun;

  for (genvar index = 0; index < NUM_ENGINES; index++) begin : gen_ports
    assign writeback_valid[index]       = writeback[index].valid;
    assign writeback_channel[index]     = writeback[index].channel;
    assign writeback_state[index]       = writeback[index].state;
    assign writeback_boundary[index]    = writeback[index].boundary;
    assign writeback_update_used[index] = writeback[index].update_used;
    assign writeback_stopped[index]     = writeback[index].stopped;
    assign writeback_overrun[index]     = writeback[index].overrun;
    assign writeback[index].ready       = writeback_ready[index];
  end

  // ==========================================================================
  // Round robin
  // ==========================================================================

  // The grant is worked out a cycle ahead from the valid flags, so that the
  // commit does not wait on the arbitration. A write-back stays valid until
  // it is taken, and an engine taken in this cycle is left out of the next
  // grant.
  logic [   NUM_ENGINES-1:0] grant_q;
  logic [   NUM_ENGINES-1:0] grant_next;
  logic [   NUM_ENGINES-1:0] take;
  logic [   NUM_ENGINES-1:0] last_grant_q;
  logic [ENGINE_INDEX_W-1:0] engine;

  always_comb begin
    logic [2*NUM_ENGINES-1:0] doubled;
    logic [2*NUM_ENGINES-1:0] mask;
    logic [  NUM_ENGINES-1:0] last;
    logic                     found;

    grant_next = '0;
    mask       = {2 * NUM_ENGINES{1'b1}};
    found      = 1'b0;
    last       = (take != '0) ? take : last_grant_q;
    for (int index = 0; index < NUM_ENGINES; index++) begin
      if (last[index]) begin
        mask = (2 * NUM_ENGINES)'({NUM_ENGINES{1'b1}}) << (index + 1);
      end
    end
    doubled = {writeback_valid & ~take, writeback_valid & ~take} & mask;
    for (int index = 0; index < 2 * NUM_ENGINES; index++) begin
      if (!found && doubled[index]) begin
        grant_next[index%NUM_ENGINES] = 1'b1;
        found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_q      <= '0;
      last_grant_q <= '0;
    end else begin
      grant_q <= grant_next;
      if (take != '0) begin
        last_grant_q <= take;
      end
    end
  end

  assign writeback_ready = (rst_n && take_enable) ? (grant_q & writeback_valid) : '0;
  assign take            = writeback_ready;

  always_comb begin
    engine = '0;
    for (int index = 0; index < NUM_ENGINES; index++) begin
      if (grant_q[index]) begin
        engine = ENGINE_INDEX_W'(index);
      end
    end
  end

  assign taken = take != '0;
  assign state = writeback_state[engine];

  // A running channel left inside the block it read
  logic [NUM_ENGINES-1:0] engine_reread;

  always_comb begin
    for (int index = 0; index < NUM_ENGINES; index++) begin
      engine_reread[index] = !writeback_stopped[index] && !writeback_overrun[index] &&
          (writeback_state[index].next_sample[BLOCK_SHIFT-1:0] != '0);
    end
  end

  // Mode after the write-back of each engine
  loop_mode_e [NUM_ENGINES-1:0] engine_mode_after;

  always_comb begin
    for (int index = 0; index < NUM_ENGINES; index++) begin
      engine_mode_after[index] =
          (writeback_update_used[index] && engine_mode_valid[index]) ? engine_mode[index] :
          channel_mode[CH_W'(writeback_channel[index])];
    end
  end


  // ==========================================================================
  // Follow-up request
  // ==========================================================================

  // An empty stage is not used by the engine, so when its epoch has begun
  // the stage is asked for the epoch after it. This also covers the start
  // epoch. A block that ends an epoch on its last sample leaves the next
  // epoch with no sample, and its stage, used or empty, is reported by the
  // dispatch once the next block is complete, because the stage after it
  // must stay open to pushes until then. The request of every engine is
  // formed ahead of the grant.
  logic           [NUM_ENGINES-1:0]              engine_request;
  stage_request_e [NUM_ENGINES-1:0]              engine_request_kind;
  logic           [NUM_ENGINES-1:0][EPOCH_W-1:0] engine_request_epoch;
  logic           [NUM_ENGINES-1:0]              engine_applied_ahead;

  always_comb begin
    for (int index = 0; index < NUM_ENGINES; index++) begin
      logic sampled;

      sampled = writeback_state[index].sample_count != '0;

      engine_request[index]       = 1'b0;
      engine_request_kind[index]  = STAGE_APPLIED;
      engine_request_epoch[index] = engine_epoch[index];
      engine_applied_ahead[index] = 1'b0;
      if (!writeback_overrun[index] && !writeback_stopped[index]) begin
        if (!sampled) begin
          engine_applied_ahead[index] = 1'b1;
        end else if (writeback_update_used[index]) begin
          engine_request[index] = 1'b1;
        end else if (writeback_state[index].epoch == engine_epoch[index]) begin
          engine_request[index]       = 1'b1;
          engine_request_kind[index]  = STAGE_NEXT;
          engine_request_epoch[index] = engine_next_epoch[index];
        end
      end
    end
  end

  // ==========================================================================
  // Fields of the write-back taken next
  // ==========================================================================

  // Everything but the state is formed in the cycle before the take, from
  // the same write-back, which stays put until it is taken. The channel's
  // mode cannot change meanwhile, because the channel is held. An applied
  // update always begins an epoch, the start epoch included.
  logic           [CHANNEL_W-1:0] channel_q;
  logic                           boundary_q;
  logic                           stopped_q;
  logic                           overrun_q;
  logic                           reread_q;
  loop_mode_e                     mode_after_q;
  logic                           epoch_began_q;
  logic           [          1:0] rate_command_q;
  logic                           applied_ahead_q;
  logic                           request_q;
  stage_request_e                 request_kind_q;
  logic           [  EPOCH_W-1:0] request_epoch_q;

  always_ff @(posedge clk) begin
    for (int index = 0; index < NUM_ENGINES; index++) begin
      if (grant_next[index]) begin
        channel_q       <= writeback_channel[index];
        boundary_q      <= writeback_boundary[index];
        stopped_q       <= writeback_stopped[index];
        overrun_q       <= writeback_overrun[index];
        reread_q        <= engine_reread[index];
        mode_after_q    <= engine_mode_after[index];
        epoch_began_q   <= writeback_boundary[index] || writeback_update_used[index];
        rate_command_q  <= writeback_update_used[index] ? engine_rate_command[index] : 2'b00;
        applied_ahead_q <= engine_applied_ahead[index];
        request_q       <= engine_request[index];
        request_kind_q  <= engine_request_kind[index];
        request_epoch_q <= engine_request_epoch[index];
      end
    end
  end

  assign channel       = channel_q;
  assign boundary      = boundary_q;
  assign stopped       = stopped_q;
  assign overrun       = overrun_q;
  assign reread        = reread_q;
  assign mode_after    = mode_after_q;
  assign epoch_began   = epoch_began_q;
  assign rate_command  = rate_command_q;
  assign applied_ahead = applied_ahead_q;
  assign request       = request_q;
  assign request_kind  = request_kind_q;
  assign request_epoch = request_epoch_q;

endmodule
