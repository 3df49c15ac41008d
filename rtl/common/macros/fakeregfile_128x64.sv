// ============================================================================
// fakeregfile_128x64.sv : simulation model of the 128 x 64 ASAP7 register file macro
// ============================================================================

module fakeregfile_128x64 #(
    parameter int WORD_DEPTH = 128,
    parameter int BITS       = 64
) (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);

  if (WORD_DEPTH != 128 || BITS != 64) begin : gen_shape_check
    $error("fakeregfile_128x64: only the 128 x 64 shape exists");
  end

  kg_macro_rf_model #(
      .DEPTH(WORD_DEPTH),
      .WIDTH(BITS)
  ) u_model (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

endmodule
