// ============================================================================
// kg_dfe_nco.sv : carry-split front-end NCO
// ============================================================================

module kg_dfe_nco
  import kg_pkg::*;
#(
    parameter int PHASE_W = 6
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic [  NCO_W-1:0] frequency,
    input  logic               step,
    output logic [PHASE_W-1:0] phase_index
);

  localparam int HALF_W = NCO_W / 2;

  logic [ NCO_W-1:0] frequency_q;
  logic [HALF_W-1:0] phase_low_q;
  logic [HALF_W-1:0] phase_high_q;
  logic              carry_q;
  logic              high_pending_q;

  // The upper half adds its carry one cycle after the lower half. Samples are
  // at least six cycles apart, so the phase is whole again before the next one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frequency_q    <= '0;
      phase_low_q    <= '0;
      phase_high_q   <= '0;
      carry_q        <= 1'b0;
      high_pending_q <= 1'b0;
    end else if (clear) begin
      frequency_q    <= frequency;
      phase_low_q    <= '0;
      phase_high_q   <= '0;
      carry_q        <= 1'b0;
      high_pending_q <= 1'b0;
    end else begin
      if (step) begin
        {carry_q, phase_low_q} <= {1'b0, phase_low_q} + {1'b0, frequency_q[HALF_W-1:0]};
      end
      if (high_pending_q) begin
        phase_high_q <= phase_high_q + frequency_q[NCO_W-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, carry_q};
      end
      high_pending_q <= step;
    end
  end

  assign phase_index = phase_high_q[HALF_W-1-:PHASE_W];

endmodule
