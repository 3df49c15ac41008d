// ============================================================================
// kg_sched_dispatch.sv : block check, merge and dispatch registers
// ============================================================================

module kg_sched_dispatch
  import kg_pkg::*;
  import kg_sched_pkg::*;
#(
    parameter int NUM_ENGINES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic restart,

    // Stage C, and the flags of its channel
    output logic                           c_valid,
    output logic       [    CHANNEL_W-1:0] c_channel,
    input  logic                           c_pass,
    input  loop_mode_e                     c_mode,
    input  logic                           c_loop_written,
    input  logic       [              1:0] c_rate_command,
    input  logic       [       BAND_W-1:0] c_band,
    input  logic       [BLOCK_INDEX_W-1:0] c_newest,
    input  logic       [BLOCK_INDEX_W-1:0] c_first,
    input  logic                           c_ring_valid,
    input  logic                           c_applied_ahead,

    // Engine for the next pick
    input  logic                 pick_valid,
    input  logic [CHANNEL_W-1:0] pick_channel,
    output logic                 any_engine_free,

    // Context words of stage D
    input cfg_words_t     cfg_rdata,
    input chan_state_t    state_rdata,
    input chan_update_t   command_rdata,
    input chan_update_t   loop_rdata,
    input slew_position_t slew_command_rdata,
    input slew_position_t slew_loop_rdata,

    input logic [(1 << BAND_W)-1:0]              complete_any,
    // TICs, and the pending bits of the stage C channel
    input logic [    TIC_SLOTS-1:0][COUNT_W-1:0] tic_count,
    input logic [    TIC_SLOTS-1:0]              c_tic_pending,

    // Decision of stage E, applied in stage F
    output logic                 f_dispatch,
    output logic                 f_cancel,
    output logic                 f_overrun,
    output logic                 f_report,
    output logic [CHANNEL_W-1:0] f_channel,
    output logic [    LAG_W-1:0] f_lag,
    output logic [  EPOCH_W-1:0] f_epoch,

    kg_if_dispatch.scheduler dispatch[NUM_ENGINES],

    // What each engine was given, for its write-back
    input  logic       [NUM_ENGINES-1:0]              writeback_taken,
    output logic       [NUM_ENGINES-1:0][EPOCH_W-1:0] engine_epoch,
    output logic       [NUM_ENGINES-1:0][EPOCH_W-1:0] engine_next_epoch,
    output logic       [NUM_ENGINES-1:0]              engine_mode_valid,
    output loop_mode_e [NUM_ENGINES-1:0]              engine_mode,
    output logic       [NUM_ENGINES-1:0][        1:0] engine_rate_command
);

  localparam int ENGINE_INDEX_W = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1;
  localparam int ENGINE_JOBS = 2;

  logic [   NUM_ENGINES-1:0]                dispatch_ready;
  logic [   NUM_ENGINES-1:0]                out_valid;
  logic [   NUM_ENGINES-1:0][CHANNEL_W-1:0] out_channel;

  // ==========================================================================
  // Free engines
  // ==========================================================================

  logic [   NUM_ENGINES-1:0]                reserved_q;
  logic [ENGINE_INDEX_W-1:0]                free_engine;
  logic [ENGINE_INDEX_W-1:0]                c_engine_q;
  logic [ENGINE_INDEX_W-1:0]                f_engine_q;
  logic [   NUM_ENGINES-1:0]                engine_free;
  logic                                     c_cancel;

  // The engines' ready flags are taken a cycle late for the pick. An engine
  // that took a block in the cycle before may have dropped its ready since,
  // so it counts as busy in that cycle.
  logic [NUM_ENGINES-1:0] dispatch_ready_q;
  logic [NUM_ENGINES-1:0] dispatch_taken_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dispatch_ready_q <= '0;
      dispatch_taken_q <= '0;
    end else begin
      dispatch_ready_q <= dispatch_ready;
      dispatch_taken_q <= out_valid & dispatch_ready;
    end
  end

  assign c_cancel        = c_valid && !c_pass;
  assign engine_free     = dispatch_ready_q & ~dispatch_taken_q & ~reserved_q & ~out_valid;
  assign any_engine_free = engine_free != '0;

  always_comb begin
    free_engine = '0;
    for (int engine = NUM_ENGINES - 1; engine >= 0; engine--) begin
      if (engine_free[engine]) begin
        free_engine = ENGINE_INDEX_W'(engine);
      end
    end
  end

  // Engines with a pick in flight
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_reserved
    always_ff @(posedge clk) begin
      if (!rst_n || restart) begin
        reserved_q[engine] <= 1'b0;
      end else if (pick_valid && free_engine == ENGINE_INDEX_W'(engine)) begin
        reserved_q[engine] <= 1'b1;
      end else if ((c_cancel && c_engine_q == ENGINE_INDEX_W'(engine)) ||
                   ((f_dispatch || f_cancel || f_overrun || f_report) &&
                    f_engine_q == ENGINE_INDEX_W'(engine))) begin
        reserved_q[engine] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Stage C
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      c_valid <= 1'b0;
    end else begin
      c_valid <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      c_channel  <= pick_channel;
      c_engine_q <= free_engine;
    end
  end

  // ==========================================================================
  // Stage D
  // ==========================================================================

  // The band comes from the channel flags in stage C. A completion in
  // stages D to F is added to the lag afterwards.
  logic                            d_valid_q;
  logic       [     CHANNEL_W-1:0] d_channel_q;
  logic       [ENGINE_INDEX_W-1:0] d_engine_q;
  loop_mode_e                      d_mode_q;
  logic                            d_loop_written_q;
  logic       [               1:0] d_rate_command_q;
  logic       [        BAND_W-1:0] d_band_q;
  logic       [ BLOCK_INDEX_W-1:0] d_newest_q;
  logic       [ BLOCK_INDEX_W-1:0] d_first_q;
  logic                            d_ring_valid_q;
  logic                            d_applied_ahead_q;
  chan_cfg_t                       d_cfg;
  logic       [     TIC_SLOTS-1:0] d_tic_pending_q;
  logic       [     TIC_SLOTS-1:0][INDEX_W-1:0] d_tic_sample_q;
  logic       [ BLOCK_INDEX_W-1:0] d_block;
  logic                            d_pulse;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= c_pass;
    end
  end

  always_ff @(posedge clk) begin
    if (c_valid) begin
      d_channel_q       <= c_channel;
      d_engine_q        <= c_engine_q;
      d_mode_q          <= c_mode;
      d_loop_written_q  <= c_loop_written;
      d_rate_command_q  <= c_rate_command;
      d_band_q          <= c_band;
      d_newest_q        <= c_newest;
      d_first_q         <= c_first;
      d_ring_valid_q    <= c_ring_valid;
      d_applied_ahead_q <= c_applied_ahead;
      d_tic_pending_q   <= c_tic_pending;
      for (int slot = 0; slot < TIC_SLOTS; slot++) begin
        d_tic_sample_q[slot] <= tic_count[slot] >> decim_shift(band_e'(c_band));
      end
    end
  end

  // The TIC given with a block is the pending one whose sample lies in it.
  // No block holds the samples of two TICs. The samples are taken in stage
  // C with the pending bits, and a slot with a pending channel keeps its
  // count until then.
  logic [TIC_SLOTS-1:0] d_tic_hit;

  always_comb begin
    for (int slot = 0; slot < TIC_SLOTS; slot++) begin
      d_tic_hit[slot] = d_tic_pending_q[slot] &&
          (d_tic_sample_q[slot][INDEX_W-1:BLOCK_SHIFT] == d_block);
    end
  end

  assign d_cfg   = cfg_decode(cfg_rdata);
  assign d_block = state_rdata.next_sample[INDEX_W-1:BLOCK_SHIFT];
  assign d_pulse = complete_any[d_band_q];

  // Loop fields of the next boundary, in a mode that takes them
  logic loop_epoch_match;
  logic loop_mode_ok;

  // The loop epoch must be the one after the state's, tested on the RAM
  // outputs without an incrementer
  assign loop_epoch_match = block_follows(
      block_index_t'(loop_rdata.epoch), block_index_t'(state_rdata.epoch), EPOCH_W
  );

  // A rate command applied at the boundary before also holds at this one,
  // because the loop rate staged for it was worked out before the command.
  chan_update_t loop_kept;

  always_comb begin
    loop_kept = loop_rdata;
    if (d_rate_command_q[RATE_CARRIER]) begin
      loop_kept.carrier_rate_valid = 1'b0;
    end
    if (d_rate_command_q[RATE_CODE]) begin
      loop_kept.code_rate_valid = 1'b0;
    end
  end
  assign loop_mode_ok     = ((command_rdata.valid && command_rdata.loop_mode_valid) ?
      (command_rdata.loop_mode == LOOP_TRACKING || command_rdata.loop_mode == LOOP_TONG) :
      (d_mode_q == LOOP_TRACKING || d_mode_q == LOOP_TONG));

  // ==========================================================================
  // Stage E
  // ==========================================================================

  logic                                e_valid_q;
  logic           [     CHANNEL_W-1:0] e_channel_q;
  logic           [ENGINE_INDEX_W-1:0] e_engine_q;
  chan_cfg_t                           e_cfg_q;
  chan_state_t                         e_state_q;
  chan_update_t                        e_command_q;
  chan_update_t                        e_loop_q;
  slew_position_t                      e_slew_command_q;
  slew_position_t                      e_slew_loop_q;
  logic                                e_loop_ok_q;
  logic                                e_ring_valid_q;
  logic                                e_applied_ahead_q;
  logic                                e_pulse_q;
  logic           [ BLOCK_INDEX_W-1:0] e_newest_q;
  logic           [ BLOCK_INDEX_W-1:0] e_first_q;
  logic           [ BLOCK_INDEX_W-1:0] e_block_q;
  logic           [       INDEX_W-1:0] e_tic_sample_q;
  logic                                e_tic_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      e_valid_q <= 1'b0;
    end else begin
      e_valid_q <= d_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (d_valid_q) begin
      e_channel_q       <= d_channel_q;
      e_engine_q        <= d_engine_q;
      e_cfg_q           <= d_cfg;
      e_state_q         <= state_rdata;
      e_command_q       <= command_rdata;
      e_loop_q          <= loop_kept;
      e_slew_command_q  <= slew_command_rdata;
      e_slew_loop_q     <= slew_loop_rdata;
      e_loop_ok_q       <= d_loop_written_q && loop_rdata.valid && loop_epoch_match &&
          loop_mode_ok;
      e_ring_valid_q    <= d_ring_valid_q;
      e_applied_ahead_q <= d_applied_ahead_q;
      e_pulse_q         <= d_pulse;
      e_newest_q        <= d_newest_q;
      e_first_q         <= d_first_q;
      e_block_q         <= d_block;
      e_tic_sample_q    <= d_tic_hit[1] ? d_tic_sample_q[1] : d_tic_sample_q[0];
      e_tic_valid_q     <= d_tic_hit != '0;
    end
  end

  // Distances and decision
  // The 54-bit distances are never formed. Their signs come from tree
  // compares, and the tests on their upper bits from equality and
  // successor tests, which need no carry chain.
  localparam int MSB = BLOCK_INDEX_W - 1;
  localparam int LAG_SHIFT = LAG_W - 1;
  localparam int INTACT_SHIFT = 3;

  if (LAG_INTACT >= (1 << INTACT_SHIFT)) begin : gen_intact_check
    $error("kg_sched_dispatch: LAG_INTACT must be below %0d", 1 << INTACT_SHIFT);
  end

  logic                     newest_behind;
  logic                     first_ahead;
  logic                     lag_borrow;
  logic                     lag_zeros;
  logic                     lag_ones;
  logic                     lag_fits;
  logic                     intact_borrow;
  logic                     intact;
  logic [     LAG_W-1:0]    lag_low;
  logic [INTACT_SHIFT-1:0]  intact_low;
  logic [BLOCK_INDEX_W-1:0] newest_lag_high;
  logic [BLOCK_INDEX_W-1:0] block_lag_high;
  logic [BLOCK_INDEX_W-1:0] newest_intact_high;
  logic [BLOCK_INDEX_W-1:0] block_intact_high;
  logic                     complete;
  logic                     overrun;
  logic                     e_pulse;

  // Sign of newest - block, and of block - first
  assign newest_behind = e_newest_q[MSB] ^ e_block_q[MSB] ^
      block_less(e_newest_q, e_block_q, BLOCK_INDEX_W - 1);
  assign first_ahead = e_block_q[MSB] ^ e_first_q[MSB] ^
      block_less(e_block_q, e_first_q, BLOCK_INDEX_W - 1);

  // Distance within the lag range: its bits from LAG_SHIFT up all equal
  assign lag_low         = e_newest_q[LAG_W-1:0] - e_block_q[LAG_W-1:0];
  assign lag_borrow      = block_less(e_newest_q, e_block_q, LAG_SHIFT);
  assign newest_lag_high = e_newest_q >> LAG_SHIFT;
  assign block_lag_high  = e_block_q >> LAG_SHIFT;
  assign lag_zeros = lag_borrow ?
      block_follows(newest_lag_high, block_lag_high, BLOCK_INDEX_W - LAG_SHIFT) :
      (newest_lag_high == block_lag_high);
  assign lag_ones = lag_borrow ? (newest_lag_high == block_lag_high) :
      block_follows(block_lag_high, newest_lag_high, BLOCK_INDEX_W - LAG_SHIFT);
  assign lag_fits = lag_zeros || lag_ones;

  // Distance from 0 to LAG_INTACT
  assign intact_low         = e_newest_q[INTACT_SHIFT-1:0] - e_block_q[INTACT_SHIFT-1:0];
  assign intact_borrow      = block_less(e_newest_q, e_block_q, INTACT_SHIFT);
  assign newest_intact_high = e_newest_q >> INTACT_SHIFT;
  assign block_intact_high  = e_block_q >> INTACT_SHIFT;
  assign intact = (intact_borrow ?
      block_follows(newest_intact_high, block_intact_high, BLOCK_INDEX_W - INTACT_SHIFT) :
      (newest_intact_high == block_intact_high)) &&
      (intact_low <= INTACT_SHIFT'(LAG_INTACT));

  assign complete = e_ring_valid_q && !newest_behind;
  assign overrun = complete && (first_ahead || !intact);
  assign e_pulse = (complete_any[e_cfg_q.band] || e_pulse_q) && e_ring_valid_q;

  // ==========================================================================
  // Stage F
  // ==========================================================================

  // The decision is registered and applied a cycle later, in the flags and
  // the dispatch registers, so that the distance logic drives only a few
  // flops. The channel stays held and the engine reserved until then. The
  // lag is the saturated distance, less the block if it is complete, plus a
  // completion in stages D to F. It is only written on a dispatch or a
  // cancel, and of those only a dispatch is complete, so the overrun test
  // stays off it.
  //
  // A channel whose stage was applied at the end of its last block is not
  // dispatched on a complete and intact block. It reports that stage
  // instead, and is picked again once the stage of the epoch after has
  // come, so the block is left as its next one and the lag is not written.
  logic             f_dispatch_q;
  logic             f_cancel_q;
  logic             f_overrun_q;
  logic             f_report_q;
  logic [CHANNEL_W-1:0] f_channel_q;
  logic [EPOCH_W-1:0] f_epoch_q;
  logic [LAG_W-1:0] f_lag_low_q;
  logic             f_in_range_q;
  logic             f_negative_q;
  logic             f_ring_valid_q;
  logic             f_pulse_q;
  logic [BAND_W-1:0] f_band_q;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      f_dispatch_q <= 1'b0;
      f_cancel_q   <= 1'b0;
      f_overrun_q  <= 1'b0;
      f_report_q   <= 1'b0;
    end else begin
      f_dispatch_q <= e_valid_q && complete && !overrun && !e_applied_ahead_q;
      f_cancel_q   <= e_valid_q && !complete;
      f_overrun_q  <= e_valid_q && overrun;
      f_report_q   <= e_valid_q && complete && !overrun && e_applied_ahead_q;
    end
  end

  always_ff @(posedge clk) begin
    if (e_valid_q) begin
      f_channel_q    <= e_channel_q;
      f_engine_q     <= e_engine_q;
      f_lag_low_q    <= lag_low;
      f_in_range_q   <= lag_fits;
      f_negative_q   <= newest_behind;
      f_ring_valid_q <= e_ring_valid_q;
      f_pulse_q      <= e_pulse;
      f_band_q       <= e_cfg_q.band;
      f_epoch_q      <= e_state_q.epoch;
    end
  end

  assign f_dispatch = f_dispatch_q;
  assign f_cancel   = f_cancel_q;
  assign f_overrun  = f_overrun_q;
  assign f_report   = f_report_q;
  assign f_channel  = f_channel_q;
  assign f_epoch    = f_epoch_q;

  logic [LAG_W-1:0] lag_down;
  logic [LAG_W-1:0] lag_up;
  logic             f_pulse;

  assign lag_down = f_lag_low_q - 1'b1;
  assign lag_up   = f_lag_low_q + 1'b1;
  assign f_pulse  = (complete_any[f_band_q] || f_pulse_q) && f_ring_valid_q;

  always_comb begin
    if (!f_ring_valid_q) begin
      f_lag = LAG_MIN;
    end else if (f_in_range_q) begin
      if (f_lag_low_q[LAG_W-1]) begin
        f_lag = f_pulse ? lag_up : f_lag_low_q;
      end else begin
        f_lag = f_pulse ? f_lag_low_q : lag_down;
      end
    end else if (f_negative_q) begin
      f_lag = f_pulse ? LAG_MIN + 1'b1 : LAG_MIN;
    end else begin
      f_lag = f_pulse ? LAG_MAX : LAG_MAX - 1'b1;
    end
  end

  // Stage merge
  chan_update_t merged;

  kg_sched_merge merge_inst (
      .command     (e_command_q),
      .loop        (e_loop_q),
      .slew_command(e_slew_command_q),
      .slew_loop   (e_slew_loop_q),
      .loop_ok     (e_loop_ok_q),
      .merged      (merged)
  );

  // ==========================================================================
  // Dispatch registers
  // ==========================================================================

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic               mode_valid;
    loop_mode_e         mode;
    logic [1:0]         rate_command;
  } given_t;

  typedef struct packed {
    given_t             given;
    logic [EPOCH_W-1:0] next_epoch;
  } job_t;

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_dispatch
    logic                             load;
    logic                             fill;
    logic                             handshake;
    given_t                           out_job_q;
    job_t                             job_q          [ENGINE_JOBS];
    logic                             take_q;
    logic                             give_q;
    logic         [BLOCK_INDEX_W-1:0] out_block;
    logic                             out_start;
    chan_cfg_t                        out_cfg;
    chan_state_t                      out_state;
    chan_update_t                     out_update;
    logic         [      INDEX_W-1:0] out_tic_sample;
    logic                             out_tic_valid;

    assign dispatch_ready[engine]        = dispatch[engine].ready;
    assign dispatch[engine].valid        = out_valid[engine];
    assign dispatch[engine].channel      = out_channel[engine];
    assign dispatch[engine].block        = out_block;
    assign dispatch[engine].start        = out_start;
    assign dispatch[engine].start_sample = out_state.next_sample;
    assign dispatch[engine].cfg          = out_cfg;
    assign dispatch[engine].state        = out_state;
    assign dispatch[engine].update       = out_update;
    assign dispatch[engine].tic_sample   = out_tic_sample;
    assign dispatch[engine].tic_valid    = out_tic_valid;

    assign load                          = f_dispatch_q && (f_engine_q == ENGINE_INDEX_W'(engine));
    assign fill                          = e_valid_q && (e_engine_q == ENGINE_INDEX_W'(engine));
    assign handshake                     = out_valid[engine] && dispatch_ready[engine];

    always_ff @(posedge clk) begin
      if (!rst_n || restart) begin
        out_valid[engine] <= 1'b0;
      end else if (load) begin
        out_valid[engine] <= 1'b1;
      end else if (dispatch_ready[engine]) begin
        out_valid[engine] <= 1'b0;
      end
    end

    // The job registers are filled by every stage E block of this engine,
    // dispatched or not, and the stage F decision sets only the valid flag.
    // The engine is reserved from the pick to stage F, so no waiting job is
    // overwritten.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_tic_valid        <= 1'b0;
        out_job_q.mode_valid <= 1'b0;
      end else if (fill) begin
        out_channel[engine]  <= e_channel_q;
        out_block            <= e_block_q;
        out_start            <= !e_state_q.started;
        out_cfg              <= e_cfg_q;
        out_state            <= e_state_q;
        out_update           <= merged;
        out_tic_sample       <= e_tic_sample_q;
        out_tic_valid        <= e_tic_valid_q;
        out_job_q.epoch      <= merged.epoch;
        out_job_q.mode_valid <= merged.loop_mode_valid;
        out_job_q.mode       <= merged.loop_mode;
        out_job_q.rate_command[RATE_CARRIER] <= e_command_q.valid &&
            e_command_q.carrier_rate_valid;
        out_job_q.rate_command[RATE_CODE] <= e_command_q.valid && e_command_q.code_rate_valid;
      end
    end

    // The engine takes its next block while it still works on the current
    // one, so the stage epoch and mode of each job it holds are kept in
    // dispatch order and read back by its write-back. The engine drops its
    // jobs on a restart, and so does this queue.
    always_ff @(posedge clk) begin
      if (!rst_n || restart) begin
        take_q <= 1'b0;
        give_q <= 1'b0;
      end else begin
        if (handshake) begin
          take_q <= !take_q;
        end
        if (writeback_taken[engine]) begin
          give_q <= !give_q;
        end
      end
    end

    // The epoch after the job's is added here, off the merge
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int job = 0; job < ENGINE_JOBS; job++) begin
          job_q[job].given.mode_valid <= 1'b0;
        end
      end else if (handshake) begin
        job_q[take_q].given      <= out_job_q;
        job_q[take_q].next_epoch <= out_job_q.epoch + 1'b1;
      end
    end

    assign engine_epoch[engine]      = job_q[give_q].given.epoch;
    assign engine_next_epoch[engine] = job_q[give_q].next_epoch;
    assign engine_mode_valid[engine] = job_q[give_q].given.mode_valid;
    assign engine_mode[engine]       = job_q[give_q].given.mode;
    assign engine_rate_command[engine] = job_q[give_q].given.rate_command;
  end

endmodule
