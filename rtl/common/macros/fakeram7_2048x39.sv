// ============================================================================
// fakeram7_2048x39.sv : simulation model of the 2048 x 39 ASAP7 RAM macro
// ============================================================================

// The macro read data is not defined after a write or an idle cycle,
// so this model drives X there.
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
