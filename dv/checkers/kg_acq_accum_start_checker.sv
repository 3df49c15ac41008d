// ============================================================================
// kg_acq_accum_start_checker.sv : accumulator job start rules
// ============================================================================

module kg_acq_accum_start_checker
  import kg_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  start,
    input logic                  busy,
    input logic [ACQ_SIZE_W-1:0] size_log2
);

  // The bank proof assumes both, so simulation checks them. The reset comes
  // from a register copy, which is unknown before the first clock edge.
  a_start_when_idle :
  assert property (@(posedge clk) !(rst_n === 1'b1 && start) || !busy);

  a_start_size :
  assert property (@(posedge clk)
    !(rst_n === 1'b1 && start) || (size_log2 >= ACQ_SIZE_W'(ACQ_LOG2_MIN) && size_log2 <= ACQ_SIZE_W'(ACQ_LOG2_MAX)));

endmodule
