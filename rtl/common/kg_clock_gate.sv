// ============================================================================
// kg_clock_gate.sv : latch-based clock gate
// ============================================================================

// Simulation model only. Synthesis and lint keep this module as a black box
// and map it onto the integrated clock-gate cell of the PDK.
module kg_clock_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic gated_clk
);

  logic enable_latch;

  always_latch begin
    if (!clk) begin
      enable_latch = enable | test_enable;
    end
  end

  assign gated_clk = clk & enable_latch;

endmodule
