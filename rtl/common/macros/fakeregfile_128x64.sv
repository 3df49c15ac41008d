// ============================================================================
// fakeregfile_128x64.sv : simulation model of the 128 x 64 ASAP7 register file macro
// ============================================================================

// A read and a write of one address at one edge return the old word.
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

  logic [BITS-1:0] memory_q[WORD_DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory_q[waddr_in] <= (memory_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory_q[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
