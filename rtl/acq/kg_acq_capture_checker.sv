// ============================================================================
// kg_acq_capture_checker.sv : capture serializer and packer assertions
// ============================================================================

module kg_acq_capture_checker
  import kg_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input logic       raw_source,
    input logic       ring_response,
    input logic [3:0] lanes_left,
    input logic       word_full,
    input logic       write_valid,
    input logic       write_ready,
    input logic       check_fail,
    input logic       done
);

  // A word may only arrive as the previous one leaves the serializer
  a_serializer_free :
  assert property (@(posedge clk) disable iff (!rst_n || raw_source)
                   ring_response |-> lanes_left <= 4'd1);

  // A full word always finds the holding register free or leaving
  a_holding_free :
  assert property (@(posedge clk) disable iff (!rst_n) word_full |-> !write_valid || write_ready);

  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n || start)
                   write_valid && !write_ready |=> write_valid);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  c_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) check_fail);

endmodule
