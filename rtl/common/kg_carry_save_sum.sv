// ============================================================================
// kg_carry_save_sum.sv : sum of rows by carry-save and carry-select
// ============================================================================

module kg_carry_save_sum #(
    parameter int WIDTH   = 32,
    parameter int ROWS    = 4,
    parameter int CHUNK_W = 10
) (
    input  logic [ ROWS-1:0][WIDTH-1:0] rows,
    output logic [WIDTH-1:0]            sum
);

  if (ROWS < 2) begin : gen_rows_check
    $error("kg_carry_save_sum needs two rows or more");
  end

  localparam int CHUNKS = (WIDTH + CHUNK_W - 1) / CHUNK_W;
  localparam int PADDED_W = CHUNKS * CHUNK_W;

  typedef logic [WIDTH-1:0] row_t;
  typedef logic [CHUNK_W-1:0] chunk_t;
  typedef logic [CHUNK_W:0] chunk_sum_t;

  // ==========================================================================
  // Compressor tree
  // ==========================================================================

  // Every level takes the rows three at a time into a sum row and a carry
  // row and passes the rest on, until two rows are left.
  function automatic int rows_after(input int levels);
    int count;
    count = ROWS;
    for (int level = 0; level < levels; level++) begin
      count = count - count / 3;
    end
    return count;
  endfunction

  function automatic int level_count();
    for (int levels = 0; levels < ROWS; levels++) begin
      if (rows_after(levels) <= 2) begin
        return levels;
      end
    end
    return ROWS;
  endfunction

  localparam int LEVELS = level_count();

  row_t sum_row;
  row_t carry_row;

  always_comb begin
    row_t current[ROWS];
    row_t next   [ROWS];
    int   count;
    int   groups;
    row_t first;
    row_t second;
    row_t third;

    first  = '0;
    second = '0;
    third  = '0;
    for (int row = 0; row < ROWS; row++) begin
      current[row] = rows[row];
      next[row]    = '0;
    end

    for (int level = 0; level < LEVELS; level++) begin
      count  = rows_after(level);
      groups = count / 3;
      for (int row = 0; row < ROWS; row++) begin
        next[row] = '0;
      end
      for (int group = 0; group < ROWS / 3; group++) begin
        if (group < groups) begin
          first           = current[3*group];
          second          = current[3*group+1];
          third           = current[3*group+2];
          next[2*group]   = first ^ second ^ third;
          next[2*group+1] = ((first & second) | (first & third) | (second & third)) << 1;
        end
      end
      for (int row = 0; row < ROWS; row++) begin
        if ((row >= 3 * groups) && (row < count)) begin
          next[row-groups] = current[row];
        end
      end
      current = next;
    end

    sum_row   = current[0];
    carry_row = current[1];
  end

  // ==========================================================================
  // Carry-select adder
  // ==========================================================================

  // Each chunk is added for both carries in, and the carry out of the chunk
  // below picks one, so no carry ripples further than one chunk. The two
  // sums are kept apart, because synthesis otherwise folds them back into
  // one adder with the picked carry as its carry in.
  logic [PADDED_W-1:0] padded_sum;
  logic [PADDED_W-1:0] padded_carry;
  logic [PADDED_W-1:0] result;
  logic [CHUNKS:1] chunk_carry;

  assign padded_sum   = PADDED_W'(sum_row);
  assign padded_carry = PADDED_W'(carry_row);

  for (genvar chunk = 0; chunk < CHUNKS; chunk++) begin : gen_chunk
    chunk_t sum_part;
    chunk_t carry_part;
    (* keep = "true" *)
    chunk_sum_t with_zero;

    assign sum_part   = padded_sum[chunk*CHUNK_W+:CHUNK_W];
    assign carry_part = padded_carry[chunk*CHUNK_W+:CHUNK_W];
    assign with_zero  = {1'b0, sum_part} + {1'b0, carry_part};

    if (chunk == 0) begin : gen_first
      assign result[CHUNK_W-1:0] = with_zero[CHUNK_W-1:0];
      assign chunk_carry[1]      = with_zero[CHUNK_W];
    end else begin : gen_select
      (* keep = "true" *)
      chunk_sum_t with_one;

      assign with_one = chunk_sum_t'(({1'b0, sum_part, 1'b1} + {1'b0, carry_part, 1'b1}) >> 1);
      assign result[chunk*CHUNK_W+:CHUNK_W] =
          chunk_carry[chunk] ? with_one[CHUNK_W-1:0] : with_zero[CHUNK_W-1:0];
      assign chunk_carry[chunk+1] = chunk_carry[chunk] ? with_one[CHUNK_W] : with_zero[CHUNK_W];
    end
  end

  assign sum = result[WIDTH-1:0];

  // Carry out of the top chunk and padding above WIDTH
  if (PADDED_W > WIDTH) begin : gen_padding
    logic unused_padding;

    assign unused_padding = ^result[PADDED_W-1:WIDTH];
  end

  logic unused_carry;

  assign unused_carry = chunk_carry[CHUNKS];

endmodule
