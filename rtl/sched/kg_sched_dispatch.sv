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

    // Decision of stage E
    output logic                 e_dispatch,
    output logic                 e_cancel,
    output logic                 e_overrun,
    output logic [CHANNEL_W-1:0] e_channel,
    output logic [    LAG_W-1:0] e_lag,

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
  logic [ENGINE_INDEX_W-1:0]                e_engine;
  logic [   NUM_ENGINES-1:0]                engine_free;
  logic                                     c_cancel;

  assign c_cancel        = c_valid && !c_pass;
  assign engine_free     = dispatch_ready & ~reserved_q & ~out_valid;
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
                   ((e_dispatch || e_cancel || e_overrun) &&
                    e_engine == ENGINE_INDEX_W'(engine))) begin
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

  // The band comes from the channel flags in stage C, so that the RAM words
  // of stage D go straight into the subtractors. A completion in stages D
  // and E is added to the lag afterwards.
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
  chan_cfg_t                       d_cfg;
  logic       [     TIC_SLOTS-1:0] d_tic_pending_q;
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
      d_channel_q      <= c_channel;
      d_engine_q       <= c_engine_q;
      d_mode_q         <= c_mode;
      d_loop_written_q <= c_loop_written;
      d_rate_command_q <= c_rate_command;
      d_band_q         <= c_band;
      d_newest_q       <= c_newest;
      d_first_q        <= c_first;
      d_ring_valid_q   <= c_ring_valid;
      d_tic_pending_q  <= c_tic_pending;
    end
  end

  // The TIC given with a block is the pending one whose sample lies in it.
  // No block holds the samples of two TICs.
  logic [TIC_SLOTS-1:0][INDEX_W-1:0] d_tic_sample;
  logic [TIC_SLOTS-1:0]              d_tic_hit;

  always_comb begin
    for (int slot = 0; slot < TIC_SLOTS; slot++) begin
      d_tic_sample[slot] = tic_count[slot] >> decim_shift(band_e'(d_band_q));
      d_tic_hit[slot] = d_tic_pending_q[slot] &&
          (d_tic_sample[slot][INDEX_W-1:BLOCK_SHIFT] == d_block);
    end
  end

  assign d_cfg   = cfg_decode(cfg_rdata);
  assign d_block = state_rdata.next_sample[INDEX_W-1:BLOCK_SHIFT];
  assign d_pulse = complete_any[d_band_q];

  // Loop fields of the next boundary, in a mode that takes them
  logic loop_epoch_match;
  logic loop_mode_ok;

  assign loop_epoch_match = (loop_rdata.epoch == state_rdata.epoch + 1'b1);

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
  logic                                e_pulse_q;
  logic           [          PART_W:0] e_newest_low_q;
  logic           [       UPPER_W-1:0] e_newest_high_q;
  logic           [          PART_W:0] e_first_low_q;
  logic           [       UPPER_W-1:0] e_first_high_q;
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
      e_channel_q      <= d_channel_q;
      e_engine_q       <= d_engine_q;
      e_cfg_q          <= d_cfg;
      e_state_q        <= state_rdata;
      e_command_q      <= command_rdata;
      e_loop_q         <= loop_kept;
      e_slew_command_q <= slew_command_rdata;
      e_slew_loop_q    <= slew_loop_rdata;
      e_loop_ok_q      <= d_loop_written_q && loop_rdata.valid && loop_epoch_match && loop_mode_ok;
      e_ring_valid_q   <= d_ring_valid_q;
      e_pulse_q        <= d_pulse;
      e_newest_low_q   <= {1'b0, d_newest_q[PART_W-1:0]} - {1'b0, d_block[PART_W-1:0]};
      e_newest_high_q  <= d_newest_q[BLOCK_INDEX_W-1:PART_W];
      e_first_low_q    <= {1'b0, d_block[PART_W-1:0]} - {1'b0, d_first_q[PART_W-1:0]};
      e_first_high_q   <= d_first_q[BLOCK_INDEX_W-1:PART_W];
      e_block_q        <= d_block;
      e_tic_sample_q   <= d_tic_hit[1] ? d_tic_sample[1] : d_tic_sample[0];
      e_tic_valid_q    <= d_tic_hit != '0;
    end
  end

  // Distances and decision
  logic [BLOCK_INDEX_W-1:0] distance;
  logic [BLOCK_INDEX_W-1:0] from_first;
  logic                     complete;
  logic                     overrun;
  logic                     behind_first;
  logic [        LAG_W-1:0] lag_saturated;
  logic                     e_pulse;

  assign distance = finish_distance(
      e_newest_low_q, e_newest_high_q, e_block_q[BLOCK_INDEX_W-1:PART_W]
  );
  assign from_first = finish_distance(
      e_first_low_q, e_block_q[BLOCK_INDEX_W-1:PART_W], e_first_high_q
  );

  assign complete = e_ring_valid_q && !distance[BLOCK_INDEX_W-1];
  assign behind_first = from_first[BLOCK_INDEX_W-1];
  assign overrun = complete && (behind_first || (distance > BLOCK_INDEX_W'(LAG_INTACT)));
  assign lag_saturated = e_ring_valid_q ? saturate(distance) : LAG_MIN;
  assign e_pulse = (complete_any[e_cfg_q.band] || e_pulse_q) && e_ring_valid_q;

  assign e_dispatch = e_valid_q && complete && !overrun;
  assign e_cancel = e_valid_q && !complete;
  assign e_overrun = e_valid_q && overrun;
  assign e_channel = e_channel_q;
  assign e_engine = e_engine_q;
  // The lag is only written on a dispatch or a cancel, and of those only a
  // dispatch is complete, so the overrun test stays off the lag.
  assign e_lag = lag_saturated - LAG_W'(complete) + LAG_W'(e_pulse);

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
    logic [EPOCH_W-1:0] next_epoch;
    logic               mode_valid;
    loop_mode_e         mode;
    logic [1:0]         rate_command;
  } job_t;

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_dispatch
    logic                             load;
    logic                             handshake;
    job_t                             out_job_q;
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

    assign load                          = e_dispatch && (e_engine_q == ENGINE_INDEX_W'(engine));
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

    always_ff @(posedge clk) begin
      if (load) begin
        out_channel[engine]  <= e_channel_q;
        out_block            <= e_block_q;
        out_start            <= !e_state_q.started;
        out_cfg              <= e_cfg_q;
        out_state            <= e_state_q;
        out_update           <= merged;
        out_tic_sample       <= e_tic_sample_q;
        out_tic_valid        <= e_tic_valid_q;
        out_job_q.epoch      <= merged.epoch;
        out_job_q.next_epoch <= merged.epoch + 1'b1;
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

    always_ff @(posedge clk) begin
      if (handshake) begin
        job_q[take_q] <= out_job_q;
      end
    end

    assign engine_epoch[engine]      = job_q[give_q].epoch;
    assign engine_next_epoch[engine] = job_q[give_q].next_epoch;
    assign engine_mode_valid[engine] = job_q[give_q].mode_valid;
    assign engine_mode[engine]       = job_q[give_q].mode;
    assign engine_rate_command[engine] = job_q[give_q].rate_command;
  end

endmodule
