// ============================================================================
// kg_loop_checker.sv : assertions on the loop engine
// ============================================================================

module kg_loop_checker
  import kg_pkg::*;
  import kg_loop_pkg::*;
#(
    parameter int NUM_CHANNELS = 128
) (
    input logic clk,
    input logic rst_n,

    input logic                      dumps_valid,
    input logic                      dumps_ready,
    input logic       [RECORD_W-1:0] dumps_data,
    input dump_side_t                dumps_side,

    input logic                ring_valid,
    input logic                ring_ready,
    input logic [RECORD_W-1:0] ring_data,

    input logic                         stage_valid,
    input logic                         stage_ready,
    input logic         [CHANNEL_W-1:0] stage_channel,
    input chan_update_t                 stage_update,

    input logic                            accept,
    input logic [        NUM_CHANNELS-1:0] lock_q,
    input logic [$clog2(NUM_CHANNELS)-1:0] in_channel,
    input logic [               SLOTS-1:0] used_q,
    input logic [              SLOT_W-1:0] alloc_q,
    input logic                            job_valid_q,
    input logic                            filter_done,
    input logic                            close_start,
    input logic                            close_locked,
    input logic                            close_done
);

  localparam int CH_W = $clog2(NUM_CHANNELS);

  // ==========================================================================
  // Ports in reset
  // ==========================================================================

  // The outputs come from flops cleared by the first reset edge.
  property quiet_in_reset;
    @(posedge clk) !rst_n ##1 !rst_n |-> !dumps_ready && !ring_valid && !stage_valid;
  endproperty

  assert property (quiet_in_reset)
  else $error("kg_loop_checker: a port is active in reset");

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  property ring_held;
    @(posedge clk) disable iff (!rst_n) ring_valid && !ring_ready |=> ring_valid && $stable(
        ring_data
    );
  endproperty

  property stage_held;
    @(posedge clk) disable iff (!rst_n) stage_valid && !stage_ready |=> stage_valid && $stable(
        stage_channel
    ) && $stable(
        stage_update
    );
  endproperty

  property ring_known;
    @(posedge clk) disable iff (!rst_n) ring_valid |-> !$isunknown(
        ring_data
    );
  endproperty

  property stage_known;
    @(posedge clk) disable iff (!rst_n) stage_valid |-> !$isunknown(
        {stage_channel, stage_update}
    );
  endproperty

  assert property (ring_held)
  else $error("kg_loop_checker: record changed before it was taken");
  assert property (stage_held)
  else $error("kg_loop_checker: stage write changed before it was taken");
  assert property (ring_known)
  else $error("kg_loop_checker: unknown bits in a record");
  assert property (stage_known)
  else $error("kg_loop_checker: unknown bits in a stage write");

  // ==========================================================================
  // Intake
  // ==========================================================================

  property accept_spacing;
    @(posedge clk) disable iff (!rst_n) accept |=> !accept [* (ACCEPT_INTERVAL - 1)];
  endproperty

  property accept_unlocked;
    @(posedge clk) disable iff (!rst_n) accept |-> !lock_q[in_channel] && !used_q[alloc_q];
  endproperty

  property job_timing;
    @(posedge clk) disable iff (!rst_n) accept |-> ##DISC_LATENCY job_valid_q;
  endproperty

  property filter_timing;
    @(posedge clk) disable iff (!rst_n) job_valid_q |-> ##(FILTER_LATENCY-1) filter_done;
  endproperty

  property close_spacing;
    @(posedge clk) disable iff (!rst_n) close_start |=> !close_start [* (ACCEPT_INTERVAL - 1)];
  endproperty

  assert property (accept_spacing)
  else $error("kg_loop_checker: two records taken within 32 cycles");
  assert property (accept_unlocked)
  else $error("kg_loop_checker: record taken for a locked channel or a used slot");
  assert property (job_timing)
  else $error("kg_loop_checker: job out of step with the discriminators");
  assert property (filter_timing)
  else $error("kg_loop_checker: filter results out of step");
  assert property (close_spacing)
  else $error("kg_loop_checker: two window closes within 32 cycles");

  // The window count kept at intake must have foreseen every close
  property close_foreseen;
    @(posedge clk) disable iff (!rst_n) close_start |-> close_locked;
  endproperty

  assert property (close_foreseen)
  else $error("kg_loop_checker: window close on a channel that was not locked");

  // ==========================================================================
  // One stage write per tracking or Tong dump
  // ==========================================================================

  int owed;
  int closes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed   <= 0;
      closes <= 0;
    end else begin
      owed <= owed + int'(accept && dumps_data[3:0] == 4'(REC_DUMP) &&
                          (dumps_side.mode == LOOP_TRACKING || dumps_side.mode == LOOP_TONG)) -
          int'(stage_valid && stage_ready);
      closes <= closes + int'(close_start) - int'(close_done);
    end
  end

  property stage_owed;
    @(posedge clk) disable iff (!rst_n) stage_valid |-> owed > 0;
  endproperty

  property closes_bounded;
    @(posedge clk) disable iff (!rst_n) closes <= 2 && closes >= 0;
  endproperty

  assert property (stage_owed)
  else $error("kg_loop_checker: stage write without a tracking or Tong dump");
  assert property (closes_bounded)
  else $error("kg_loop_checker: more than two window closes in flight");

  // Unused bits of the record stream
  logic unused;
  assign unused = ^{dumps_valid, dumps_data[RECORD_W-1:4], CH_W'(0)};

endmodule
