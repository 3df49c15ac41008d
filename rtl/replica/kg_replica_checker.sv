// ============================================================================
// kg_replica_checker.sv : chip source assertions
// ============================================================================

module kg_replica_checker #(
    parameter int SEGMENTS = 2,
    parameter int COUNT_W  = 7,
    parameter int SHIFTS   = 5,
    parameter int QUEUE    = 96
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic load,

    input logic                memory,
    input logic                read_index,
    input logic [SEGMENTS-1:0] read_select,
    input logic                free_ready,
    input logic                start_held,
    input logic [ COUNT_W-1:0] count,
    input logic [  SHIFTS-1:0] take_select
);

  // ==========================================================================
  // Segment read select
  // ==========================================================================

  a_read_select_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n || clear || load)
                   read_select == (SEGMENTS'(1) << read_index));

  // The next free segment is rewritten in every cycle, so it must never
  // hold a word that is still being unloaded
  a_free_segment_idle :
  assert property (@(posedge clk) disable iff (!rst_n || clear || load) !free_ready);

  // The start position is registered a cycle ahead of the load, so the job
  // inputs must not change in the cycle before it
  a_start_held_at_load :
  assert property (@(posedge clk) disable iff (!rst_n || clear) load |-> start_held);

  // ==========================================================================
  // Chip take
  // ==========================================================================

  // The window shifts at most four chips a pass, and a memory source is
  // never asked for chips that it has not queued
  logic [COUNT_W-1:0] take;

  always_comb begin
    take = '0;
    for (int chips = 0; chips < SHIFTS; chips++) begin
      if (take_select[chips]) begin
        take = COUNT_W'(chips);
      end
    end
  end

  a_take_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n || clear) $onehot(take_select));

  a_take_queued :
  assert property (@(posedge clk) disable iff (!rst_n || clear || load) memory |-> (take <= count));

  a_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || clear || load)
                   memory |-> (count <= COUNT_W'(QUEUE)));

endmodule
