// ============================================================================
// kg_acq_doppler_checker.sv : assertions on the Doppler mixer input
// ============================================================================

module kg_acq_doppler_checker
  import kg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      valid,
    input logic      first,
    input logic      last,
    input acq_pair_t sample
);

  // Snapshot samples are 4-bit values, sign extended
  for (genvar lane = 0; lane < 2; lane++) begin : gen_lane
    a_four_bit :
    assert property (@(posedge clk) disable iff (!rst_n) valid |-> $signed(
        sample[lane].i
    ) >= -8 && $signed(
        sample[lane].i
    ) <= 7 && $signed(
        sample[lane].q
    ) >= -8 && $signed(
        sample[lane].q
    ) <= 7);
  end

  a_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !last |=> valid && !first);

endmodule
