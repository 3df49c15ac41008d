// ============================================================================
// kg_acq_cache_checker.sv : assertions on the spectrum cache
// ============================================================================

module kg_acq_cache_checker (
    input logic clk,
    input logic rst_n,

    input logic read_enable,
    input logic write_enable,
    input logic build_begin,
    input logic build_end,
    input logic slot_exists
);

  a_read_or_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_enable && write_enable));

  a_build_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) !(build_begin && build_end));

  a_build_existing :
  assert property (@(posedge clk) disable iff (!rst_n) build_begin || build_end |-> slot_exists);

endmodule
