// ============================================================================
// kg_mitig_notch_product.sv : signed multiply for the notches
// ============================================================================

module kg_mitig_notch_product #(
    parameter int A_W      = 14,
    parameter int B_W      = 12,
    parameter int A_SLICES = 2,
    parameter int B_SLICES = 2
) (
    input  logic                      clk,
    input  logic signed [    A_W-1:0] a,
    input  logic signed [    B_W-1:0] b,
    output logic signed [A_W+B_W-1:0] product
);

  localparam int PRODUCT_W = A_W + B_W;
  localparam int A_SLICE_W = (A_W + A_SLICES - 1) / A_SLICES;
  localparam int B_SLICE_W = (B_W + B_SLICES - 1) / B_SLICES;
  localparam int A_TOP_W = A_W - A_SLICE_W * (A_SLICES - 1);
  localparam int B_TOP_W = B_W - B_SLICE_W * (B_SLICES - 1);
  localparam int PARTIAL_W = A_SLICE_W + B_SLICE_W + 2;
  localparam int ROWS = A_SLICES * B_SLICES;

  typedef logic signed [A_SLICE_W:0] a_slice_t;
  typedef logic signed [B_SLICE_W:0] b_slice_t;
  typedef logic signed [PARTIAL_W-1:0] partial_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  // ==========================================================================
  // Operand slices
  // ==========================================================================

  // Both operands are cut into slices, the low ones unsigned and the top one
  // signed, so that no stage holds a carry chain as long as a full product.
  a_slice_t a_slice[A_SLICES];
  b_slice_t b_slice[B_SLICES];

  for (genvar slice = 0; slice < A_SLICES - 1; slice++) begin : g_a_low
    assign a_slice[slice] = a_slice_t'({1'b0, a[slice*A_SLICE_W+:A_SLICE_W]});
  end
  assign a_slice[A_SLICES-1] = a_slice_t'($signed(a[A_W-1-:A_TOP_W]));

  for (genvar slice = 0; slice < B_SLICES - 1; slice++) begin : g_b_low
    assign b_slice[slice] = b_slice_t'({1'b0, b[slice*B_SLICE_W+:B_SLICE_W]});
  end
  assign b_slice[B_SLICES-1] = b_slice_t'($signed(b[B_W-1-:B_TOP_W]));

  // ==========================================================================
  // Stage 1: operand copies
  // ==========================================================================

  // Every partial product takes its operands from registers of its own, so
  // that no operand bit drives more than one slice of the array.
  (* keep = "true" *)
  a_slice_t a_copy[A_SLICES][B_SLICES];
  (* keep = "true" *)
  b_slice_t b_copy[A_SLICES][B_SLICES];

  always_ff @(posedge clk) begin
    for (int slice_a = 0; slice_a < A_SLICES; slice_a++) begin
      for (int slice_b = 0; slice_b < B_SLICES; slice_b++) begin
        a_copy[slice_a][slice_b] <= a_slice[slice_a];
        b_copy[slice_a][slice_b] <= b_slice[slice_b];
      end
    end
  end

  // ==========================================================================
  // Stage 2: partial products of the slices
  // ==========================================================================

  partial_t partial[A_SLICES][B_SLICES];

  always_ff @(posedge clk) begin
    for (int slice_a = 0; slice_a < A_SLICES; slice_a++) begin
      for (int slice_b = 0; slice_b < B_SLICES; slice_b++) begin
        partial[slice_a][slice_b] <= partial_t'(a_copy[slice_a][slice_b])
            * partial_t'(b_copy[slice_a][slice_b]);
      end
    end
  end

  // ==========================================================================
  // Stage 3: sum of the shifted partial products
  // ==========================================================================

  // The partial products are summed by a compressor tree and a carry-select
  // adder, since a plain sum leaves a carry chain the length of the product.
  // A signed partial is not sign-extended. Its sign bit is inverted in place
  // and the constant row takes 2^k off for a sign at bit k, which keeps the
  // sign register off every column above it.
  function automatic product_t sign_constant();
    product_t constant;
    int       position;
    constant = '0;
    for (int slice_a = 0; slice_a < A_SLICES; slice_a++) begin
      for (int slice_b = 0; slice_b < B_SLICES; slice_b++) begin
        position = slice_a * A_SLICE_W + slice_b * B_SLICE_W + PARTIAL_W - 1;
        if (((slice_a == A_SLICES - 1) || (slice_b == B_SLICES - 1)) && (position < PRODUCT_W)) begin
          constant = constant - (product_t'(1) << position);
        end
      end
    end
    return constant;
  endfunction

  localparam product_t SIGN_CONSTANT = sign_constant();

  logic [       ROWS:0][PRODUCT_W-1:0] rows;
  logic [PRODUCT_W-1:0]                sum;

  // Low slices of both operands give a partial that is never negative
  always_comb begin
    for (int slice_a = 0; slice_a < A_SLICES; slice_a++) begin
      for (int slice_b = 0; slice_b < B_SLICES; slice_b++) begin
        if ((slice_a == A_SLICES - 1) || (slice_b == B_SLICES - 1)) begin
          rows[slice_a*B_SLICES+slice_b] = product_t'({
            !partial[slice_a][slice_b][PARTIAL_W-1], partial[slice_a][slice_b][PARTIAL_W-2:0]
          }) << (slice_a * A_SLICE_W + slice_b * B_SLICE_W);
        end else begin
          rows[slice_a*B_SLICES+slice_b] = product_t'(partial[slice_a][slice_b][PARTIAL_W-2:0])
              << (slice_a * A_SLICE_W + slice_b * B_SLICE_W);
        end
      end
    end
    rows[ROWS] = SIGN_CONSTANT;
  end

  kg_carry_save_sum #(
      .WIDTH(PRODUCT_W),
      .ROWS (ROWS + 1)
  ) u_sum (
      .rows(rows),
      .sum (sum)
  );

  always_ff @(posedge clk) begin
    product <= sum;
  end

endmodule
