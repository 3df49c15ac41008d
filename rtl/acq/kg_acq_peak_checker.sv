// ============================================================================
// kg_acq_peak_checker.sv : assertions on the peak and result registers
// ============================================================================

module kg_acq_peak_checker (
    input logic clk,
    input logic rst_n,

    input logic item_valid,
    input logic item_peak,
    input logic item_scan,
    input logic item_first,
    input logic candidate_valid,
    input logic candidate_last,
    input logic delay_valid,
    input logic delay_first,
    input logic result_done,
    input logic result_room,
    input logic bin_valid,
    input logic bin_ready,
    input logic summary_valid,
    input logic summary_ready
);

  // A finished result must find room in the queue
  a_result_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) result_done |-> result_room);

  a_bin_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bin_valid && !bin_ready |=> bin_valid);

  a_summary_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      summary_valid && !summary_ready |=> summary_valid);

  a_summary_after_bins :
  assert property (@(posedge clk) disable iff (!rst_n) summary_valid |-> !bin_valid);

  // The scan of a bin must start after its peak has settled
  a_peak_before_scan :
  assert property (@(posedge clk) disable iff (!rst_n)
      candidate_valid && candidate_last |-> !(delay_valid && delay_first));

  c_peak_and_scan :
  cover property (@(posedge clk) disable iff (!rst_n)
      item_valid && item_peak && item_scan && item_first);

endmodule
