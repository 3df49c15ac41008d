// ============================================================================
// kg_loop_multiply.sv : 17 x 17 signed multiplier with registered operands
// ============================================================================

module kg_loop_multiply
  import kg_loop_pkg::*;
(
    input  logic                        clk,
    input  logic signed [    MUL_W-1:0] a,
    input  logic signed [    MUL_W-1:0] b,
    output logic signed [PRODUCT_W-1:0] product
);

  localparam int SPLIT_W = 6;
  localparam int HIGH_W = MUL_W - 2 * SPLIT_W;

  // The operands are registered first, because they come from wide selects.
  // The multiply is then split on bits 6 and 12 of b over two stages, so
  // that no stage holds more than a 17 x 7 array.
  logic signed [       MUL_W-1:0] a_q;
  logic signed [       MUL_W-1:0] b_q;
  logic signed [ MUL_W+SPLIT_W:0] low_q;
  logic signed [ MUL_W+SPLIT_W:0] middle_q;
  logic signed [MUL_W+HIGH_W-1:0] high_q;

  always_ff @(posedge clk) begin
    a_q <= a;
    b_q <= b;
  end

  always_ff @(posedge clk) begin
    low_q    <= a_q * $signed({1'b0, b_q[SPLIT_W-1:0]});
    middle_q <= a_q * $signed({1'b0, b_q[2*SPLIT_W-1:SPLIT_W]});
    high_q   <= a_q * $signed(b_q[MUL_W-1:2*SPLIT_W]);
  end

  always_ff @(posedge clk) begin
    product <= (PRODUCT_W'(high_q) <<< (2 * SPLIT_W)) + (PRODUCT_W'(middle_q) <<< SPLIT_W) +
        PRODUCT_W'(low_q);
  end

endmodule
