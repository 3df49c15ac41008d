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
    input logic [TIC_SLOT_W-1:0]                        done_slot
);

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

  for (genvar slot = 0; slot < TIC_SLOTS; slot++) begin : gen_slot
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
