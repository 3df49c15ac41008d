// ============================================================================
// kg_sched_checker.sv : ownership, stage and record order assertions
// ============================================================================

module kg_sched_checker
  import kg_pkg::*;
  import kg_sched_pkg::*;
#(
    parameter int NUM_CHANNELS = 128,
    parameter int NUM_ENGINES  = 2
) (
    input logic clk,
    input logic rst_n,
    input logic restart,

    input logic                                  pick_pass,
    input logic                                  pick_ring_valid,
    input logic [NUM_ENGINES-1:0]                dispatch_valid,
    input logic [NUM_ENGINES-1:0]                dispatch_ready,
    input logic [NUM_ENGINES-1:0][CHANNEL_W-1:0] dispatch_channel,
    input logic [NUM_ENGINES-1:0]                writeback_valid,
    input logic [NUM_ENGINES-1:0]                writeback_ready,
    input logic [NUM_ENGINES-1:0][CHANNEL_W-1:0] writeback_channel,

    input logic                 request_valid,
    input logic                 request_ready,
    input stage_request_e       request_kind,
    input logic [CHANNEL_W-1:0] request_channel,
    input logic                 request_room,
    input logic                 report_grant,
    input logic [CHANNEL_W-1:0] report_channel,
    input logic                 control_grant,
    input logic                 wb_request_push,
    input logic                 answer_valid,
    input logic                 answer_ready,
    input logic [CHANNEL_W-1:0] answer_channel,

    input logic                           ring_valid,
    input logic                           ring_ready,
    input logic [RECORD_BEATS*BEAT_W-1:0] ring_data,

    input logic [NUM_ENGINES+1:0] source_ready,

    input logic                    stopped,
    input logic [   CHANNEL_W-1:0] stopped_channel,
    input logic [             7:0] stopped_reason,
    input logic [NUM_CHANNELS-1:0] request_pending,

    input logic  [NUM_CHANNELS-1:0] active,
    input logic  [NUM_CHANNELS-1:0] halting,
    input halt_e [NUM_CHANNELS-1:0] halt_kind,
    input logic  [NUM_CHANNELS-1:0] held,
    input logic  [NUM_CHANNELS-1:0] applied_ahead,
    input logic  [NUM_CHANNELS-1:0] start_pending,
    input logic  [NUM_CHANNELS-1:0] stop_at_start,
    input logic  [NUM_CHANNELS-1:0] resume_cut
);

  localparam int CH_W = $clog2(NUM_CHANNELS);
  localparam int OWNER_W = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1;

  logic [NUM_ENGINES-1:0] dispatched;
  logic [NUM_ENGINES-1:0] written_back;

  assign dispatched   = dispatch_valid & dispatch_ready;
  assign written_back = writeback_valid & writeback_ready;

  // ==========================================================================
  // Ownership
  // ==========================================================================

  // The engines drop their jobs at a timebase restart without write-backs,
  // so the restart releases every channel here too.
  logic [NUM_CHANNELS-1:0]              held_q;
  logic [NUM_CHANNELS-1:0][OWNER_W-1:0] owner_q;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      held_q <= '0;
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (written_back[engine]) begin
          held_q[CH_W'(writeback_channel[engine])] <= 1'b0;
        end
      end
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (dispatched[engine]) begin
          held_q[CH_W'(dispatch_channel[engine])]  <= 1'b1;
          owner_q[CH_W'(dispatch_channel[engine])] <= OWNER_W'(engine);
        end
      end
    end
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_engine
    assert property (@(posedge clk) disable iff (!rst_n || restart)
        dispatched[engine] |-> !held_q[CH_W'(dispatch_channel[engine])])
    else
      $error(
          "kg_sched_checker: channel %0d dispatched to engine %0d while held",
          dispatch_channel[engine],
          engine
      );

    assert property (@(posedge clk) disable iff (!rst_n || restart)
        written_back[engine] |-> (held_q[CH_W'(writeback_channel[engine])] &&
                                  owner_q[CH_W'(writeback_channel[engine])] == OWNER_W'(engine)))
    else
      $error(
          "kg_sched_checker: write-back of channel %0d from engine %0d it does not hold",
          writeback_channel[engine],
          engine
      );

    for (genvar other = engine + 1; other < NUM_ENGINES; other++) begin : gen_pair
      assert property (@(posedge clk) disable iff (!rst_n)
          (dispatched[engine] && dispatched[other]) |->
          (dispatch_channel[engine] != dispatch_channel[other]))
      else
        $error(
            "kg_sched_checker: channel %0d dispatched to two engines at once",
            dispatch_channel[engine]
        );
    end

    // The write-back follows each engine's jobs in a two-entry queue
    logic [1:0] jobs_q;

    always_ff @(posedge clk) begin
      if (!rst_n || restart) begin
        jobs_q <= '0;
      end else begin
        jobs_q <= jobs_q + 2'(dispatched[engine]) - 2'(written_back[engine]);
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n || restart)
        dispatched[engine] |-> (jobs_q - 2'(written_back[engine]) < 2'd2))
    else $error("kg_sched_checker: engine %0d took a third job", engine);

    assert property (@(posedge clk) disable iff (!rst_n || restart)
        written_back[engine] |-> (jobs_q != '0))
    else $error("kg_sched_checker: engine %0d wrote back a job it was not given", engine);

    // Valid holds until the engine takes the block, or a restart drops it
    assert property (@(posedge clk) disable iff (!rst_n || restart)
        (dispatch_valid[engine] && !dispatch_ready[engine] && !restart) |=>
        (dispatch_valid[engine] && $stable(
        dispatch_channel[engine]
    )));
  end

  // A ready channel's band has completed a block in this timebase, so the
  // lag that stage F writes is never taken from a band that is not valid
  a_pick_band_valid :
  assert property (@(posedge clk) disable iff (!rst_n || restart) pick_pass |-> pick_ring_valid)
  else $error("kg_sched_checker: channel in stage C of a band with no complete block");

  // ==========================================================================
  // Stage requests
  // ==========================================================================

  logic [NUM_CHANNELS-1:0] outstanding_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      if (answer_valid && answer_ready) begin
        outstanding_q[CH_W'(answer_channel)] <= 1'b0;
      end
      if (request_valid && request_ready) begin
        outstanding_q[CH_W'(request_channel)] <= 1'b1;
      end
    end
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_stage
    assert property (@(posedge clk) disable iff (!rst_n)
        dispatched[engine] |-> !outstanding_q[CH_W'(dispatch_channel[engine])])
    else
      $error(
          "kg_sched_checker: channel %0d dispatched with a stage request outstanding",
          dispatch_channel[engine]
      );
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (request_valid && request_ready) |-> !outstanding_q[CH_W'(request_channel)])
  else $error("kg_sched_checker: second stage request for channel %0d", request_channel);

  assert property (@(posedge clk) disable iff (!rst_n)
      (answer_valid && answer_ready) |-> outstanding_q[CH_W'(answer_channel)])
  else $error("kg_sched_checker: stage write for channel %0d without a request", answer_channel);

  // One push a cycle into the request queue, and only into free room
  a_request_push_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({report_grant, control_grant, wb_request_push}))
  else $error("kg_sched_checker: two stage requests pushed in one cycle");

  a_request_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (report_grant || control_grant || wb_request_push) |-> request_room)
  else $error("kg_sched_checker: stage request pushed into a full queue");

  // ==========================================================================
  // Stages applied at a block end
  // ==========================================================================

  // A stage applied with the last sample of a block is reported by a
  // STAGE_APPLIED request that leaves for the command queue before the
  // channel's next dispatch. A channel that stops first owes nothing.
  logic [NUM_CHANNELS-1:0] ahead_before_q;
  logic [NUM_CHANNELS-1:0] owed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_before_q <= '0;
      owed_q         <= '0;
    end else begin
      ahead_before_q <= applied_ahead;
      owed_q         <= owed_q | (applied_ahead & ~ahead_before_q);
      if (request_valid && request_ready && request_kind == STAGE_APPLIED) begin
        owed_q[CH_W'(request_channel)] <= 1'b0;
      end
      if (stopped) begin
        owed_q[CH_W'(stopped_channel)] <= 1'b0;
      end
    end
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_ahead
    a_dispatch_not_ahead :
    assert property (@(posedge clk) disable iff (!rst_n)
        dispatched[engine] |-> !applied_ahead[CH_W'(dispatch_channel[engine])])
    else
      $error(
          "kg_sched_checker: channel %0d dispatched with its stage applied ahead",
          dispatch_channel[engine]
      );

    a_dispatch_after_report :
    assert property (@(posedge clk) disable iff (!rst_n)
        dispatched[engine] |-> !owed_q[CH_W'(dispatch_channel[engine])])
    else
      $error(
          "kg_sched_checker: channel %0d dispatched before its applied stage was reported",
          dispatch_channel[engine]
      );

    a_writeback_not_ahead :
    assert property (@(posedge clk) disable iff (!rst_n)
        written_back[engine] |-> !applied_ahead[CH_W'(writeback_channel[engine])])
    else
      $error(
          "kg_sched_checker: write-back of channel %0d with its stage applied ahead",
          writeback_channel[engine]
      );
  end

  a_report_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_grant |-> applied_ahead[CH_W'(report_channel)])
  else $error("kg_sched_checker: report of channel %0d without a stage applied ahead",
              report_channel);

  // A channel-stop record waits for the answer to the channel's last stage
  // request, which the command queue holds until the status records before
  // it have left. A START's APPLIED record therefore precedes the stop.
  // The CONFIG stop is written before its START's status, as specified.
  a_stop_after_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stopped && stopped_reason != REASON_CONFIG) |-> !request_pending[CH_W'(stopped_channel)])
  else $error("kg_sched_checker: channel %0d stopped with a stage request outstanding",
              stopped_channel);

  // ==========================================================================
  // Dump order
  // ==========================================================================

  // Dumps of one channel leave in increasing epoch order, compared by the
  // sign of the 32-bit difference because epoch numbers wrap. A
  // channel-stop record ends the run, and the next start begins a new one.
  logic [NUM_CHANNELS-1:0]              seen_q;
  logic [NUM_CHANNELS-1:0][EPOCH_W-1:0] last_epoch_q;
  logic                                 ring_taken;
  logic [             3:0]              ring_kind;
  logic [        CH_W-1:0]              ring_channel;
  logic [     EPOCH_W-1:0]              ring_epoch;
  logic [     EPOCH_W-1:0]              epoch_step;

  assign ring_taken   = ring_valid && ring_ready;
  assign ring_kind    = ring_data[3:0];
  assign ring_channel = CH_W'(ring_data[12:6]);
  assign ring_epoch   = ring_data[63:32];
  assign epoch_step   = ring_epoch - last_epoch_q[ring_channel];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else if (ring_taken) begin
      if (ring_kind == REC_DUMP) begin
        seen_q[ring_channel]       <= 1'b1;
        last_epoch_q[ring_channel] <= ring_epoch;
      end else if (ring_kind == REC_CHANNEL_STOP) begin
        seen_q[ring_channel] <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (ring_taken && ring_kind == REC_DUMP && seen_q[ring_channel]) |->
      (epoch_step != '0 && !epoch_step[EPOCH_W-1]))
  else
    $error(
        "kg_sched_checker: dump of channel %0d epoch %0d after epoch %0d",
        ring_channel,
        ring_epoch,
        last_epoch_q[ring_channel]
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      (ring_valid && !ring_ready) |=> (ring_valid && $stable(
      ring_data
  )));

  // ==========================================================================
  // Restart
  // ==========================================================================

  logic [NUM_CHANNELS-1:0] timebase_halt;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      timebase_halt[channel] = halting[channel] && (halt_kind[channel] == HALT_TIMEBASE);
    end
  end

  // After a restart no channel runs on, including one whose START was
  // being applied
  assert property (@(posedge clk) disable iff (!rst_n) restart |=> ((active & ~halting) == '0))
  else $error("kg_sched_checker: channel active without a stop after a restart");

  assert property (@(posedge clk) disable iff (!rst_n) (stop_at_start & ~start_pending) == '0)
  else $error("kg_sched_checker: stop at start marked without a START pending");

  // A START pushed before a restart makes its channel active only to stop
  logic [NUM_CHANNELS-1:0] active_before_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_before_q <= '0;
    end else begin
      active_before_q <= active;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (active & ~active_before_q & stop_at_start & ~timebase_halt) == '0)
  else $error("kg_sched_checker: channel started after a restart without a TIMEBASE stop");

  // A resume point is kept only while its block is held or the restart
  // that cut it is stopping the channel
  assert property (@(posedge clk) disable iff (!rst_n) (resume_cut & ~held & ~timebase_halt) == '0)
  else $error("kg_sched_checker: resume point of a channel neither held nor stopping at a restart");

  // ==========================================================================
  // Reset
  // ==========================================================================

  // No input is taken in reset. Registered valids are low from the second
  // reset cycle on.
  assert property (@(posedge clk) !rst_n |-> (source_ready == '0 && writeback_ready == '0))
  else $error("kg_sched_checker: transfer taken in reset");

  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |->
      (dispatch_valid == '0 && !request_valid && !ring_valid))
  else $error("kg_sched_checker: valid driven in reset");

endmodule
