// ============================================================================
// kg_time_request_checker.sv : TIC request and timebase record assertions
// ============================================================================

module kg_time_request_checker
  import kg_pkg::*;
  import kg_time_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // TIC generator
    input logic       tic_restart,
    input logic       now,
    input logic [1:0] now_waiting_q,
    input logic       now_take,
    input logic       now_overflow,
    input logic       arm_request_q,
    input logic       idle,
    input logic       deciding,
    input logic       source_now,
    input logic       set_valid,
    input logic       refuse,

    // Record merge
    input logic                             merge_restart,
    input logic [        7:0]               restarts,
    input logic [COUNT_W-1:0]               first_count,
    input logic                             timebase_q,
    input logic [        1:0]               stage_valid_q,
    input logic [        1:0]               stage_timebase_q,
    input logic [        1:0][RECORD_W-1:0] stage_q
);

  // ==========================================================================
  // TIC requests
  // ==========================================================================

  // A waiting TIC_NOW leaves the count only when the sequencer takes it
  a_now_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !now_take |=> now_waiting_q >= $past(
      now_waiting_q
  ));

  a_now_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    now && !now_overflow |=> now_waiting_q != '0);

  a_now_overflow_refused :
  assert property (@(posedge clk) disable iff (!rst_n) now_overflow |-> refuse);

  // A TIC_NOW reaching the decision is set, refused or sent back by a restart
  a_now_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
    deciding && source_now |-> set_valid || refuse || tic_restart);

  // An arm stays posted until the sequencer takes it
  a_arm_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    arm_request_q && !(idle && !tic_restart) |=> arm_request_q);

  // ==========================================================================
  // Timebase record
  // ==========================================================================

  logic [        7:0] latest_restarts_q;
  logic [COUNT_W-1:0] latest_count_q;
  logic               restarted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restarted_q <= 1'b0;
    end else if (merge_restart) begin
      restarted_q <= 1'b1;
    end
    if (merge_restart) begin
      latest_restarts_q <= restarts;
      latest_count_q    <= first_count;
    end
  end

  logic [1:0] staged_timebase;

  assign staged_timebase = stage_valid_q & stage_timebase_q;

  // One timebase record at most waits, and it is the latest restart's
  a_one_timebase :
  assert property (@(posedge clk) disable iff (!rst_n)
    2'(timebase_q) + 2'(staged_timebase[0]) + 2'(staged_timebase[1]) <= 2'd1);

  for (genvar entry = 0; entry < 2; entry++) begin : gen_entry
    a_timebase_latest :
    assert property (@(posedge clk) disable iff (!rst_n)
      staged_timebase[entry] && restarted_q |->
      stage_q[entry] == timebase_record(
        latest_restarts_q, latest_count_q
    ));
  end

endmodule
