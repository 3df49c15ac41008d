// ============================================================================
// fakeram_256x64.sv : simulation model of the 256 x 64 ASAP7 RAM macro
// ============================================================================

module fakeram_256x64 #(
    parameter int WORD_DEPTH = 256,
    parameter int BITS       = 64
) (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  if (WORD_DEPTH != 256 || BITS != 64) begin : gen_shape_check
    $error("fakeram_256x64: only the 256 x 64 shape exists");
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
