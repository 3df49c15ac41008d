// ============================================================================
// kg_acq_replica_checker.sv : assertions on the acquisition replica
// ============================================================================

module kg_acq_replica_checker
  import kg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      stream,
    input logic                      memory,
    input logic                      step,
    input logic                      head_present,
    input logic                      word_change,
    input logic                      request,
    input logic                      request_ready,
    input logic [CODEMEM_ADDR_W-1:0] request_address
);

  // A memory code must never run out of fetched words while it streams
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) stream && memory |-> head_present);

  a_pop_present :
  assert property (@(posedge clk) disable iff (!rst_n) word_change |-> head_present);

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      request && !request_ready |=> request && $stable(
      request_address
  ));

  c_word_change :
  cover property (@(posedge clk) disable iff (!rst_n) stream && step && word_change);

endmodule
