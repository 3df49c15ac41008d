// ============================================================================
// kg_replica_window_checker.sv : replica window assertions
// ============================================================================

module kg_replica_window_checker #(
    parameter int SHIFTS = 5
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic              load,
    input logic              source_load,
    input logic              all_arrived,
    input logic              filling,
    input logic              ready,
    input logic [SHIFTS-1:0] shift,
    input logic [SHIFTS-1:0] advance
);

  // ==========================================================================
  // Loads
  // ==========================================================================

  // The shift reaches the sources without a load gate, so a window must
  // neither fill nor move in the cycle that it or its sources are loaded
  a_load_not_filling :
  assert property (@(posedge clk) disable iff (!rst_n || clear) load |-> !filling);

  a_load_no_shift :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   (load || source_load) |-> (shift == SHIFTS'(1)));

  // The registered source load must match the state and arrivals it was
  // formed ahead of
  a_source_load_on_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) source_load == all_arrived);

  // ==========================================================================
  // Passes
  // ==========================================================================

  a_pass_on_ready_window :
  assert property (@(posedge clk) disable iff (!rst_n || clear) (advance != SHIFTS'(1)) |-> ready);

endmodule
