// ============================================================================
// kg_sched_flags.sv : per-channel flags of the scheduler
// ============================================================================

module kg_sched_flags
  import kg_pkg::*;
  import kg_sched_pkg::*;
#(
    parameter int NUM_CHANNELS = 128
) (
    input logic clk,
    input logic rst_n,
    input logic restart,

    // Ring views by band code
    input logic [(1<<BAND_W)-1:0]                    complete_any,
    input logic [(1<<BAND_W)-1:0]                    band_first_any,
    input logic [(1<<BAND_W)-1:0]                    band_valid_any,
    input logic [(1<<BAND_W)-1:0][BLOCK_INDEX_W-1:0] newest_any,

    // Pick and dispatch
    input  logic [        NUM_CHANNELS-1:0] pick_set,
    input  logic                            c_valid,
    input  logic [$clog2(NUM_CHANNELS)-1:0] c_index,
    output logic                            c_pass,
    input  logic                            f_dispatch,
    input  logic                            f_cancel,
    input  logic                            f_overrun,
    input  logic                            f_report,
    input  logic                            report_sent,
    input  logic [$clog2(NUM_CHANNELS)-1:0] f_index,
    input  logic [               LAG_W-1:0] f_lag,

    // Write-back
    input logic                                  wb_commit,
    input logic       [$clog2(NUM_CHANNELS)-1:0] wb_index,
    input logic                                  wb_overrun,
    input logic                                  wb_stopped,
    input logic                                  wb_reread,
    input logic                                  wb_applied_ahead,
    input loop_mode_e                            wb_mode_after,

    // Stage requests, answers and loop stages
    input logic                            request_push,
    input logic [$clog2(NUM_CHANNELS)-1:0] request_index,
    input logic                            answer_valid,
    input logic [$clog2(NUM_CHANNELS)-1:0] answer_index,
    input logic                            answer_slew,
    input logic                            loop_valid,
    input logic [$clog2(NUM_CHANNELS)-1:0] loop_index,
    input logic                            loop_slew,
    input logic                            loop_owed,
    input logic [$clog2(NUM_CHANNELS)-1:0] loop_owed_index,

    // Sequencer events
    input logic                                  slewed,
    input logic                                  slewed_loop,
    input logic       [$clog2(NUM_CHANNELS)-1:0] slewed_index,
    input logic                                  start_handshake,
    input logic                                  start_queued,
    input logic       [           CHANNEL_W-1:0] start_queued_channel,
    input logic       [$clog2(NUM_CHANNELS)-1:0] start_index,
    input logic                                  start_done,
    input logic                                  started,
    input logic       [$clog2(NUM_CHANNELS)-1:0] started_index,
    input logic       [              BAND_W-1:0] started_band,
    input logic       [       BLOCK_INDEX_W-1:0] started_block,
    input loop_mode_e                            started_mode,
    input logic                                  stopped,
    input logic       [$clog2(NUM_CHANNELS)-1:0] stopped_index,
    input logic       [                     7:0] stopped_reason,
    input logic                                  stop_counts,

    output logic       [NUM_CHANNELS-1:0]             active_q,
    output halt_e      [NUM_CHANNELS-1:0]             halt_kind_q,
    output logic       [NUM_CHANNELS-1:0]             outstanding_q,
    output logic       [NUM_CHANNELS-1:0]             slew_command_q,
    output logic       [NUM_CHANNELS-1:0]             slew_loop_q,
    output logic       [NUM_CHANNELS-1:0]             loop_written_q,
    output logic       [NUM_CHANNELS-1:0]             applied_ahead_q,
    output logic       [NUM_CHANNELS-1:0][BAND_W-1:0] band_q,
    output loop_mode_e [NUM_CHANNELS-1:0]             mode_q,
    output logic       [NUM_CHANNELS-1:0][       7:0] overrun_stops_q,
    output logic       [NUM_CHANNELS-1:0][       2:0] last_reason_q,

    output logic [NUM_CHANNELS-1:0] ready,
    output logic [NUM_CHANNELS-1:0] behind,
    output logic [NUM_CHANNELS-1:0] ahead,
    output logic [NUM_CHANNELS-1:0] window_active,
    output logic [NUM_CHANNELS-1:0] start_blocked,
    output logic [NUM_CHANNELS-1:0] stop_eligible
);

  localparam int CH_W = $clog2(NUM_CHANNELS);

  // ==========================================================================
  // Channel flags
  // ==========================================================================

  logic [NUM_CHANNELS-1:0]            queued_q;
  logic [NUM_CHANNELS-1:0]            halting_q;
  logic [NUM_CHANNELS-1:0]            starting_q;
  logic [NUM_CHANNELS-1:0]            held_q;
  logic [NUM_CHANNELS-1:0]            loop_pending_q;
  logic [NUM_CHANNELS-1:0]            stop_at_start_q;
  logic [NUM_CHANNELS-1:0][LAG_W-1:0] lag_q;

  // The lag of a new channel is written a cycle after its start, and is
  // read from the start register in that cycle
  logic                               start_pending_q;
  logic [        CH_W-1:0]            start_index_q;
  logic [       LAG_W-1:0]            start_lag_q;
  logic [NUM_CHANNELS-1:0][LAG_W-1:0] lag;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      lag[channel] = (start_pending_q && start_index_q == CH_W'(channel)) ? start_lag_q :
          lag_q[channel];
      ready[channel] = active_q[channel] && !held_q[channel] && !halting_q[channel] &&
          !outstanding_q[channel] && !slew_command_q[channel] && !slew_loop_q[channel] &&
          !loop_pending_q[channel] && !lag[channel][LAG_W-1];
      behind[channel] = ready[channel] && ($signed(lag[channel]) >= $signed(LAG_W'(LAG_BEHIND)));
      // A halting channel is never ahead. Its lag already counts the block
      // it stops in, so only its stop record can tell where it ended.
      ahead[channel] = active_q[channel] && !held_q[channel] && !halting_q[channel] &&
          lag[channel][LAG_W-1];
    end
  end

  // A stage C channel that stopped being ready since its pick is cancelled
  logic c_cancel;

  assign c_pass = c_valid && active_q[c_index] && !halting_q[c_index] && !outstanding_q[c_index] &&
      !slew_command_q[c_index] && !slew_loop_q[c_index];
  assign c_cancel = c_valid && !c_pass;

  assign window_active = active_q | starting_q | queued_q;
  assign start_blocked = active_q | starting_q | held_q | halting_q | outstanding_q;
  assign stop_eligible = halting_q & ~outstanding_q & ~held_q & ~loop_pending_q;

  // ==========================================================================
  // Lag of a starting channel
  // ==========================================================================

  // Worked out continuously from the sequencer's start sample, which is
  // steady for hundreds of cycles before the channel becomes active. The
  // distance is taken from the newest index of two cycles before, and a
  // block completion in the two cycles since is added. The three parts of
  // the distance are subtracted side by side, those above the lowest with
  // and without a borrow, and only the flags that the saturation needs are
  // registered. The borrows pick among them a cycle later, so the lag is the
  // saturate of the full distance without a carry chain or wide compare in
  // the last cycle.
  localparam int TOP_W = BLOCK_INDEX_W - 2 * PART_W;

  logic [BLOCK_INDEX_W-1:0] start_newest_q;
  logic                     start_pulse_q;
  logic                     start_ring_valid_q;

  always_ff @(posedge clk) begin
    start_newest_q <= newest_any[started_band];
    start_pulse_q  <= complete_any[started_band];
  end

  // Parts of the distance
  logic [ PART_W:0] start_low;
  logic [ PART_W:0] start_middle_plain;
  logic [ PART_W:0] start_middle_borrow;
  logic [TOP_W-1:0] start_top_plain;
  logic [TOP_W-1:0] start_top_borrow;

  assign start_low = {1'b0, start_newest_q[PART_W-1:0]} - {1'b0, started_block[PART_W-1:0]};
  assign start_middle_plain = {1'b0, start_newest_q[PART_W+:PART_W]}
      - {1'b0, started_block[PART_W+:PART_W]};
  assign start_middle_borrow = {1'b0, start_newest_q[PART_W+:PART_W]}
      - {1'b0, started_block[PART_W+:PART_W]} - 1'b1;
  assign start_top_plain = start_newest_q[BLOCK_INDEX_W-1-:TOP_W]
      - started_block[BLOCK_INDEX_W-1-:TOP_W];
  assign start_top_borrow = start_newest_q[BLOCK_INDEX_W-1-:TOP_W]
      - started_block[BLOCK_INDEX_W-1-:TOP_W] - 1'b1;

  // Registered flags, index 0 without and 1 with a borrow
  logic             start_low_borrow_q;
  logic [LAG_W-1:0] start_low_lag_q;
  logic [LAG_W-1:0] start_low_next_q;
  logic             start_low_max_q;
  logic             start_low_zeros_q;
  logic             start_low_ones_q;
  logic [      1:0] start_middle_borrow_q;
  logic [      1:0] start_middle_zeros_q;
  logic [      1:0] start_middle_ones_q;
  logic [      1:0] start_top_zeros_q;
  logic [      1:0] start_top_ones_q;
  logic [      1:0] start_top_sign_q;

  always_ff @(posedge clk) begin
    start_low_borrow_q       <= start_low[PART_W];
    start_low_lag_q          <= start_low[LAG_W-1:0];
    start_low_next_q         <= start_low[LAG_W-1:0] + 1'b1;
    start_low_max_q          <= start_low[LAG_W-1:0] == LAG_MAX;
    start_low_zeros_q        <= start_low[PART_W-1:LAG_W-1] == '0;
    start_low_ones_q         <= start_low[PART_W-1:LAG_W-1] == '1;
    start_middle_borrow_q[0] <= start_middle_plain[PART_W];
    start_middle_borrow_q[1] <= start_middle_borrow[PART_W];
    start_middle_zeros_q[0]  <= start_middle_plain[PART_W-1:0] == '0;
    start_middle_zeros_q[1]  <= start_middle_borrow[PART_W-1:0] == '0;
    start_middle_ones_q[0]   <= start_middle_plain[PART_W-1:0] == '1;
    start_middle_ones_q[1]   <= start_middle_borrow[PART_W-1:0] == '1;
    start_top_zeros_q[0]     <= start_top_plain == '0;
    start_top_zeros_q[1]     <= start_top_borrow == '0;
    start_top_ones_q[0]      <= start_top_plain == '1;
    start_top_ones_q[1]      <= start_top_borrow == '1;
    start_top_sign_q[0]      <= start_top_plain[TOP_W-1];
    start_top_sign_q[1]      <= start_top_borrow[TOP_W-1];
    start_ring_valid_q       <= band_valid_any[started_band];
  end

  // Saturated lag and its increment
  logic             start_middle_borrow_out;
  logic             start_in_range;
  logic             start_negative;
  logic [LAG_W-1:0] start_lag_base;
  logic [LAG_W-1:0] start_lag_next;
  logic             start_lag_max;
  logic [LAG_W-1:0] start_lag;

  assign start_middle_borrow_out = start_middle_borrow_q[start_low_borrow_q];
  assign start_negative = start_top_sign_q[start_middle_borrow_out];
  assign start_in_range = (start_low_zeros_q && start_middle_zeros_q[start_low_borrow_q] &&
                           start_top_zeros_q[start_middle_borrow_out]) ||
      (start_low_ones_q && start_middle_ones_q[start_low_borrow_q] &&
       start_top_ones_q[start_middle_borrow_out]);
  assign start_lag_base = start_in_range ? start_low_lag_q : (start_negative ? LAG_MIN : LAG_MAX);
  assign start_lag_next = start_in_range ? start_low_next_q : LAG_MIN + 1'b1;
  assign start_lag_max = start_in_range ? start_low_max_q : !start_negative;
  // A start in the cycle of the band's first completion, or in the cycle
  // after it, has no valid distance yet and would miss the reset of every
  // lag to zero at that completion. It takes zero too, and the dispatch
  // works out its real lag.
  logic start_band_open;

  assign start_band_open = band_first_any[started_band] || band_valid_any[started_band];
  assign start_lag = !start_band_open ? LAG_MIN : !start_ring_valid_q ? '0 :
      ((start_pulse_q || complete_any[started_band]) && !start_lag_max) ? start_lag_next :
      start_lag_base;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_pending_q <= 1'b0;
    end else begin
      start_pending_q <= started;
    end
  end

  always_ff @(posedge clk) begin
    if (started) begin
      start_index_q <= started_index;
      start_lag_q   <= start_lag;
    end
  end

  // ==========================================================================
  // Channel flag updates
  // ==========================================================================

  // The per-channel fields clear from registered copies of the reset, a
  // cycle after the flags. Until then every reader of a field is held off
  // by a flag (active, halting) or by the window's sequencer, and nothing
  // that writes a field can happen in the first cycle after a reset.
  localparam int CLEAR_GROUP = 8;
  localparam int CLEAR_COPIES = (NUM_CHANNELS + CLEAR_GROUP - 1) / CLEAR_GROUP;

  logic [CLEAR_COPIES-1:0] field_clear;

  kg_clear_tree #(
      .COPIES(CLEAR_COPIES)
  ) clear_tree_inst (
      .clk    (clk),
      .clear  (!rst_n),
      .clear_q(field_clear)
  );

  // A START job that held back its block's last sample is followed by
  // another job on that block, so the lag given at its dispatch grows by
  // one. The step is added in each channel's own update, so that no lag is
  // read through a channel select.
  logic [NUM_CHANNELS-1:0] reread;

  assign reread = (wb_commit && wb_reread) ? (NUM_CHANNELS'(1) << wb_index) : '0;

  // Saturation of the lag steps
  logic [NUM_CHANNELS-1:0] lag_full;
  logic [NUM_CHANNELS-1:0] lag_one_short;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      lag_full[channel]      = lag[channel] == LAG_MAX;
      lag_one_short[channel] = lag[channel] == LAG_MAX - 1'b1;
    end
  end

  // The updates run in reset too, and the reset below overrides them, so
  // that the reset is not an enable of the update logic
  always_ff @(posedge clk) begin
    // Lag follows block completions and re-read blocks
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (band_first_any[band_q[channel]]) begin
        lag_q[channel] <= LAG_W'(reread[channel]);
      end else if ((complete_any[band_q[channel]] || reread[channel]) && !lag_full[channel]) begin
        if (complete_any[band_q[channel]] && reread[channel] && !lag_one_short[channel]) begin
          lag_q[channel] <= lag[channel] + LAG_W'(2);
        end else begin
          lag_q[channel] <= lag[channel] + 1'b1;
        end
      end else begin
        lag_q[channel] <= lag[channel];
      end
    end

    // Pick, cancel and dispatch
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (pick_set[channel]) held_q[channel] <= 1'b1;
    end
    if (c_cancel) begin
      held_q[c_index] <= 1'b0;
    end
    if (f_dispatch || f_cancel) begin
      lag_q[f_index] <= f_lag;
    end
    if (f_cancel || f_report) begin
      held_q[f_index] <= 1'b0;
    end

    // A stage applied at the end of a block is reported before the next
    // dispatch. A report that found the request queue full is tried again.
    if (report_sent) begin
      applied_ahead_q[f_index] <= 1'b0;
    end
    if (started) begin
      applied_ahead_q[started_index] <= 1'b0;
    end

    // Write-back
    if (wb_commit) begin
      held_q[wb_index] <= 1'b0;
      applied_ahead_q[wb_index] <= wb_applied_ahead;
      if (wb_overrun) begin
        halting_q[wb_index]   <= 1'b1;
        halt_kind_q[wb_index] <= HALT_OVERRUN;
      end else if (wb_stopped) begin
        halting_q[wb_index]   <= 1'b1;
        halt_kind_q[wb_index] <= HALT_COMMAND;
      end else begin
        mode_q[wb_index] <= wb_mode_after;
      end
    end

    // Stage requests and answers
    if (request_push) begin
      outstanding_q[request_index] <= 1'b1;
    end
    if (answer_valid) begin
      outstanding_q[answer_index] <= 1'b0;
      if (answer_slew) begin
        slew_command_q[answer_index] <= 1'b1;
      end
    end
    // A dump of a tracking or Tong channel owes one loop update, and the
    // channel is neither dispatched nor stopped until it is written.
    if (loop_owed) begin
      loop_pending_q[loop_owed_index] <= 1'b1;
    end
    if (loop_valid) begin
      loop_written_q[loop_index] <= 1'b1;
      loop_pending_q[loop_index] <= 1'b0;
      if (loop_slew) begin
        slew_loop_q[loop_index] <= 1'b1;
      end
    end
    if (slewed) begin
      if (slewed_loop) begin
        slew_loop_q[slewed_index] <= 1'b0;
      end else begin
        slew_command_q[slewed_index] <= 1'b0;
      end
    end

    // Start
    if (start_queued && int'(start_queued_channel) < NUM_CHANNELS) begin
      queued_q[CH_W'(start_queued_channel)] <= 1'b1;
    end
    if (start_handshake) begin
      starting_q[start_index] <= 1'b1;
      queued_q[start_index]   <= 1'b0;
    end
    if (start_done) begin
      starting_q <= '0;
    end
    if (started) begin
      active_q[started_index]       <= 1'b1;
      band_q[started_index]         <= started_band;
      mode_q[started_index]         <= started_mode;
      outstanding_q[started_index]  <= 1'b1;
      halting_q[started_index]      <= stop_at_start_q[started_index] || restart;
      halt_kind_q[started_index]    <= HALT_TIMEBASE;
      slew_command_q[started_index] <= 1'b0;
      slew_loop_q[started_index]    <= 1'b0;
      loop_pending_q[started_index] <= 1'b0;
      loop_written_q[started_index] <= 1'b0;
    end

    // Stop. A START refused by the configuration checks leaves the band of
    // its configuration, which the time unit compares and records for it.
    if (stopped) begin
      last_reason_q[stopped_index] <= stopped_reason[2:0];
    end
    if (stopped && stopped_reason == REASON_CONFIG) begin
      band_q[stopped_index] <= started_band;
    end
    if (stop_counts) begin
      active_q[stopped_index]  <= 1'b0;
      halting_q[stopped_index] <= 1'b0;
    end
    // Each channel increments its own count, so no count is read through
    // a channel select
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (stop_counts && stopped_reason == REASON_OVERRUN && stopped_index == CH_W'(channel) &&
          overrun_stops_q[channel] != '1) begin
        overrun_stops_q[channel] <= overrun_stops_q[channel] + 1'b1;
      end
    end

    // Timebase restart stops every active channel. A START pushed before it
    // is still applied, and its channel is halted as it becomes active, so
    // that the stop record names the start epoch and sample.
    if (restart) begin
      held_q          <= '0;
      stop_at_start_q <= stop_at_start_q | ((queued_q | starting_q) & ~active_q);
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (active_q[channel] && !halting_q[channel]) begin
          halting_q[channel]   <= 1'b1;
          halt_kind_q[channel] <= HALT_TIMEBASE;
        end
      end
    end
    if (start_done) begin
      stop_at_start_q[started_index] <= 1'b0;
    end

    // An overrun found in stage E is applied in stage F, after the
    // restart, because the channel would have been halting already
    if (f_overrun) begin
      held_q[f_index]      <= 1'b0;
      halting_q[f_index]   <= 1'b1;
      halt_kind_q[f_index] <= HALT_OVERRUN;
    end

    if (!rst_n) begin
      active_q        <= '0;
      queued_q        <= '0;
      starting_q      <= '0;
      held_q          <= '0;
      halting_q       <= '0;
      outstanding_q   <= '0;
      slew_command_q  <= '0;
      slew_loop_q     <= '0;
      loop_pending_q  <= '0;
      loop_written_q  <= '0;
      applied_ahead_q <= '0;
      stop_at_start_q <= '0;
    end

    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (field_clear[channel/CLEAR_GROUP]) begin
        lag_q[channel]           <= '0;
        band_q[channel]          <= '0;
        mode_q[channel]          <= LOOP_OPEN;
        halt_kind_q[channel]     <= HALT_COMMAND;
        overrun_stops_q[channel] <= '0;
        last_reason_q[channel]   <= '0;
      end
    end
  end

endmodule
