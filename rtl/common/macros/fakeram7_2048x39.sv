// ============================================================================
// fakeram7_2048x39.sv : simulation model of the 2048 x 39 ASAP7 RAM macro
// ============================================================================

module fakeram7_2048x39 #(
    parameter int WORD_DEPTH = 2048,
    parameter int BITS       = 39
) (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  if (WORD_DEPTH != 2048 || BITS != 39) begin : gen_shape_check
    $error("fakeram7_2048x39: only the 2048 x 39 shape exists");
  end

  kg_macro_sp_model #(
      .DEPTH(WORD_DEPTH),
      .WIDTH(BITS)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
