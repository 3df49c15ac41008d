// ============================================================================
// kg_halfband_cover.sv : cover point of the half-band stages
// ============================================================================

module kg_halfband_cover (
    input logic clk,
    input logic rst_n,
    input logic saturate
);

  c_halfband_saturate :
  cover property (@(posedge clk) disable iff (!rst_n) saturate);

endmodule
