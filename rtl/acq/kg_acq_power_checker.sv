// ============================================================================
// kg_acq_power_checker.sv : assertions on the power stage
// ============================================================================

module kg_acq_power_checker
  import kg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 valid,
    input logic [ACQ_EXP_W-1:0] exponent
);

  // The power exponent 2 e must fit its field
  a_exponent_fits :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> exponent < ACQ_EXP_W'(128));

endmodule
