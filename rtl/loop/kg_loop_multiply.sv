// ============================================================================
// kg_loop_multiply.sv : signed multiplier with registered operands
// ============================================================================

module kg_loop_multiply
  import kg_loop_pkg::*;
#(
    parameter int WIDTH   = MUL_W,
    parameter int SPLIT_W = 4
) (
    input  logic                        clk,
    input  logic signed [    MUL_W-1:0] a,
    input  logic signed [    MUL_W-1:0] b,
    output logic signed [PRODUCT_W-1:0] product
);

  localparam int BITS = WIDTH - 1;
  localparam int SLICES = (BITS + SPLIT_W - 1) / SPLIT_W;
  localparam int PADDED_W = SLICES * SPLIT_W;
  localparam int SLICE_W = WIDTH + SPLIT_W + 1;

  // The operands are registered first, because they come from wide selects,
  // and cut to WIDTH bits, which the caller's values fit. The multiply is
  // then split over two stages on slices of b below its sign bit, so that
  // no stage holds more than a WIDTH x (SPLIT_W + 1) array. The sign bit of
  // b weighs -2^BITS and adds -a in its place.
  logic signed [    WIDTH-1:0] a_q;
  logic signed [    WIDTH-1:0] b_q;
  logic        [ PADDED_W-1:0] b_magnitude;
  logic signed [  SLICE_W-1:0] slice_q     [SLICES];
  logic signed [      WIDTH:0] sign_q;
  logic signed [PRODUCT_W-1:0] sum;

  always_ff @(posedge clk) begin
    a_q <= WIDTH'(a);
    b_q <= WIDTH'(b);
  end

  assign b_magnitude = PADDED_W'(b_q[BITS-1:0]);

  // Operand bits above WIDTH
  if (WIDTH < MUL_W) begin : gen_unused
    logic unused_high;

    assign unused_high = ^{a[MUL_W-1:WIDTH], b[MUL_W-1:WIDTH]};
  end

  always_ff @(posedge clk) begin
    for (int slice = 0; slice < SLICES; slice++) begin
      slice_q[slice] <= a_q * $signed({1'b0, b_magnitude[slice*SPLIT_W+:SPLIT_W]});
    end
    sign_q <= b_q[WIDTH-1] ? -(WIDTH + 1)'(a_q) : '0;
  end

  always_comb begin
    sum = PRODUCT_W'(sign_q) <<< BITS;
    for (int slice = 0; slice < SLICES; slice++) begin
      sum = sum + (PRODUCT_W'(slice_q[slice]) <<< (slice * SPLIT_W));
    end
  end

  always_ff @(posedge clk) begin
    product <= sum;
  end

endmodule
