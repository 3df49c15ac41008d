// ============================================================================
// fakeram_256x64.sv : simulation model of the 256 x 64 ASAP7 RAM macro
// ============================================================================

// The macro read data is not defined after a write or an idle cycle,
// so this model drives X there.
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

  logic [BITS-1:0] memory_q[WORD_DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      memory_q[addr_in] <= wd_in;
    end
  end

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= memory_q[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
