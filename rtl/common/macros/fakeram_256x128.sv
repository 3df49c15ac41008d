// ============================================================================
// fakeram_256x128.sv : simulation model of the 256 x 128 ASAP7 RAM macro
// ============================================================================

module fakeram_256x128 #(
    parameter int WORD_DEPTH = 256,
    parameter int BITS       = 128
) (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [127:0] wd_in,
    output logic [127:0] rd_out
);

  if (WORD_DEPTH != 256 || BITS != 128) begin : gen_shape_check
    $error("fakeram_256x128: only the 256 x 128 shape exists");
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
