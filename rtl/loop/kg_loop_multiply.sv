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
  localparam int SIGN_W = WIDTH + 1;
  localparam int ROWS = SLICES + 3;

  typedef logic [SLICE_W-1:0] slice_t;
  typedef logic [PRODUCT_W-1:0] product_t;

  // The operands are registered first, because they come from wide selects,
  // and cut to WIDTH bits, which the caller's values fit. The multiply is
  // then split over two stages on slices of b below its sign bit, so that
  // no stage holds more than a WIDTH x (SPLIT_W + 1) array. The sign bit of
  // b weighs -2^BITS and adds -a in its place, as ~a and a one.
  logic signed [   WIDTH-1:0] a_q;
  logic signed [   WIDTH-1:0] b_q;
  logic        [PADDED_W-1:0] b_magnitude;
  logic        [ SLICE_W-1:0] slice_q     [SLICES];
  logic        [  SIGN_W-1:0] sign_q;
  logic                       sign_one_q;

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

  // ==========================================================================
  // Slices of the product
  // ==========================================================================

  // A row of a signed value keeps its sign bit inverted in place and a
  // constant row takes 2^k off for each sign at bit k. No sign bit is then
  // copied into the columns above it, which would load it with every one.
  function automatic slice_t slice_constant();
    slice_t constant;
    constant = '0;
    for (int bit_index = 0; bit_index < SPLIT_W; bit_index++) begin
      constant = constant - (slice_t'(1) << (BITS + bit_index));
    end
    return constant;
  endfunction

  localparam slice_t SLICE_CONSTANT = slice_constant();

  for (genvar slice = 0; slice < SLICES; slice++) begin : gen_slice
    logic   [SPLIT_W:0][SLICE_W-1:0] rows;
    slice_t                          sum;

    always_comb begin
      logic [WIDTH-1:0] selected;
      for (int bit_index = 0; bit_index < SPLIT_W; bit_index++) begin
        selected = a_q & {WIDTH{b_magnitude[slice*SPLIT_W+bit_index]}};
        rows[bit_index] = slice_t'({!selected[WIDTH-1], selected[WIDTH-2:0]}) << bit_index;
      end
      rows[SPLIT_W] = SLICE_CONSTANT;
    end

    kg_carry_save_sum #(
        .WIDTH(SLICE_W),
        .ROWS (SPLIT_W + 1)
    ) u_sum (
        .rows(rows),
        .sum (sum)
    );

    always_ff @(posedge clk) begin
      slice_q[slice] <= sum;
    end
  end

  always_ff @(posedge clk) begin
    sign_q     <= b_q[WIDTH-1] ? ~SIGN_W'(a_q) : '0;
    sign_one_q <= b_q[WIDTH-1];
  end

  // ==========================================================================
  // Sum of the slices
  // ==========================================================================

  function automatic product_t product_constant();
    product_t constant;
    constant = '0;
    for (int slice = 0; slice < SLICES; slice++) begin
      constant = constant - (product_t'(1) << (slice * SPLIT_W + SLICE_W - 1));
    end
    constant = constant - (product_t'(1) << (BITS + SIGN_W - 1));
    return constant;
  endfunction

  localparam product_t PRODUCT_CONSTANT = product_constant();

  logic     [ROWS-1:0][PRODUCT_W-1:0] rows;
  product_t                           sum;

  always_comb begin
    for (int slice = 0; slice < SLICES; slice++) begin
      rows[slice] = product_t'({!slice_q[slice][SLICE_W-1], slice_q[slice][SLICE_W-2:0]})
          << (slice * SPLIT_W);
    end
    rows[SLICES]   = product_t'({!sign_q[SIGN_W-1], sign_q[SIGN_W-2:0]}) << BITS;
    rows[SLICES+1] = product_t'(sign_one_q) << BITS;
    rows[SLICES+2] = PRODUCT_CONSTANT;
  end

  kg_carry_save_sum #(
      .WIDTH  (PRODUCT_W),
      .ROWS   (ROWS),
      .CHUNK_W(12)
  ) u_sum (
      .rows(rows),
      .sum (sum)
  );

  always_ff @(posedge clk) begin
    product <= sum;
  end

endmodule
