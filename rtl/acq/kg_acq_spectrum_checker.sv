// ============================================================================
// kg_acq_spectrum_checker.sv : assertions on the spectrum product
// ============================================================================

module kg_acq_spectrum_checker
  import kg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 take,
    input logic                 first,
    input logic                 last,
    input logic                 odd,
    input logic                 read_enable,
    input logic [ACQ_EXP_W-1:0] frame_exponent,
    input logic [ACQ_EXP_W-1:0] slot_exponent
);

  // A frame has no gap, so the held word always belongs to the odd cycle
  a_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) take && !last |=> take && !first);

  a_even_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_enable |-> take && !odd);

  a_exponent_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> {1'b0, frame_exponent} + {1'b0, slot_exponent} + 9'd8 < 9'd256);

endmodule
