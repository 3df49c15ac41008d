// ============================================================================
// kg_blanker_cover.sv : cover point of the pulse blanker
// ============================================================================

module kg_blanker_cover (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic enable,
    input logic exceed,
    input logic holding
);

  c_blank_hold :
  cover property (@(posedge clk) disable iff (!rst_n) valid && enable && holding && !exceed);

endmodule
