// ============================================================================
// kg_acq_fft_twiddle.sv : twiddle multiplier of two lanes
// ============================================================================

module kg_acq_fft_twiddle
  import kg_pkg::*;
  import kg_acq_fft_pkg::*;
#(
    parameter int POSITION_W = 13,
    // Pair number of a lane twiddle, from 1 up; 0 for the cross stage, which
    // turns lane 1 only
    parameter int PAIR       = 1,
    parameter bit INVERSE    = 1'b0
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      clear,
    input  fft_tag_t  in_tag,
    input  acq_pair_t in_data,
    output fft_tag_t  out_tag,
    output acq_pair_t out_data
);

  localparam int TABLE_INDEX_W = $clog2(ACQ_TWIDDLE_POINTS);
  localparam int ROM_LATENCY = 4;
  localparam int ALIGN = ROM_LATENCY + 1;  // input to coefficient
  localparam int LATENCY = ALIGN + 6;
  localparam int HALF_W = 8;
  localparam int PARTIAL_W = 2 * HALF_W + 2;
  localparam int HALF_PRODUCT_W = ACQ_DATA_W + HALF_W + 2;
  localparam int PRODUCT_W = ACQ_DATA_W + ACQ_TWIDDLE_W;
  localparam int PRODUCT_LOW_W = 20;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam logic [SUM_W-1:0] ROUND = SUM_W'(1) << (ACQ_TWIDDLE_FRAC - 1);

  if (PAIR > 0 && 2 * PAIR >= POSITION_W) begin : gen_pair_check
    $error("kg_acq_fft_twiddle: pair %0d has no twiddle at this size", PAIR);
  end

  // ==========================================================================
  // Table index
  // ==========================================================================

  logic [POSITION_W-1:0] position_q;
  logic [POSITION_W-1:0] position;
  logic [   TABLE_INDEX_W-1:0] index;
  logic [   TABLE_INDEX_W-1:0] index_q;

  assign position = in_tag.first ? '0 : position_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position_q <= '0;
    end else if (in_tag.valid) begin
      position_q <= position + 1'b1;
    end
  end

  if (PAIR == 0) begin : gen_cross_index
    // Bit-reversed position, scaled to the table
    always_comb begin
      index = '0;
      for (int b = 0; b < POSITION_W; b++) begin
        index[TABLE_INDEX_W-2-b] = position[b];
      end
    end
  end else begin : gen_pair_index
    localparam int LOW_W = 2 * PAIR;
    localparam int E_W = LOW_W + 2;
    logic [LOW_W-1:0] low;
    logic             high_0;
    logic             high_1;
    logic [  E_W-1:0] exponent;

    assign low    = position[LOW_W-1:0];
    assign high_0 = position[LOW_W];
    if (LOW_W + 1 < POSITION_W) begin : gen_high_1
      assign high_1 = position[LOW_W+1];
    end else begin : gen_no_high_1
      assign high_1 = 1'b0;
    end

    assign exponent = (high_1 ? E_W'(low) : '0) + (high_0 ? E_W'({low, 1'b0}) : '0);
    assign index    = TABLE_INDEX_W'(exponent) << (TABLE_INDEX_W - E_W);
  end

  always_ff @(posedge clk) begin
    index_q <= index;
  end

  // One coefficient copy per lane, product pair and operand byte, and one
  // operand copy per product and coefficient byte, so that each copy feeds
  // a single byte multiplier
  localparam int COPIES = (PAIR == 0) ? 4 : 8;

  logic [COPIES-1:0][ACQ_TWIDDLE_W-1:0] cosine;
  logic [COPIES-1:0][ACQ_TWIDDLE_W-1:0] sine;

  // The cross stage turns lane 1 only, so it needs no copies for lane 0
  function automatic int copy_of(input int lane, input int product, input int operand_byte);
    return (COPIES == 8) ? 4 * lane + 2 * (product / 2) + operand_byte :
        2 * (product / 2) + operand_byte;
  endfunction

  kg_acq_fft_rom #(
      .COPIES(COPIES)
  ) u_rom (
      .clk   (clk),
      .index (index_q),
      .cosine(cosine),
      .sine  (sine)
  );

  // ==========================================================================
  // Alignment of points and tags
  // ==========================================================================

  // The last alignment stage is the operand copy of each product
  acq_pair_t data_align_q[  ALIGN-1];
  fft_tag_t  tag_q       [LATENCY-1];

  always_ff @(posedge clk) begin
    data_align_q[0] <= in_data;
    for (int i = 1; i < ALIGN - 1; i++) begin
      data_align_q[i] <= data_align_q[i-1];
    end
  end

  (* dont_touch = "true" *) logic signed [ACQ_DATA_W-1:0] operand_q[2][4][2];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int coefficient_byte = 0; coefficient_byte < 2; coefficient_byte++) begin
        operand_q[lane][0][coefficient_byte] <= data_align_q[ALIGN-2][lane].i;
        operand_q[lane][1][coefficient_byte] <= data_align_q[ALIGN-2][lane].q;
        operand_q[lane][2][coefficient_byte] <= data_align_q[ALIGN-2][lane].q;
        operand_q[lane][3][coefficient_byte] <= data_align_q[ALIGN-2][lane].i;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int i = 0; i < LATENCY - 1; i++) begin
        tag_q[i] <= '0;
      end
    end else begin
      tag_q[0] <= in_tag;
      for (int i = 1; i < LATENCY - 1; i++) begin
        tag_q[i] <= tag_q[i-1];
      end
    end
  end

  // ==========================================================================
  // Multiply, four stages
  // ==========================================================================

  // Lane, then the products i C, q S, q C and i S. Operand and coefficient
  // each split into a signed upper byte and an unsigned lower one, so that
  // the first stage holds byte products only. The second stage joins them
  // by operand half, and the third and fourth join the halves.
  typedef logic signed [PARTIAL_W-1:0] partial_t;
  typedef logic signed [HALF_PRODUCT_W-1:0] half_product_t;

  logic signed   [ACQ_TWIDDLE_W-1:0] coefficient   [2][4] [2];
  partial_t                          partial_q     [2][4] [2] [2];
  half_product_t                     half_product_q[2][4] [2];
  logic signed   [    PRODUCT_W-1:0] product_q     [2][4];

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int p = 0; p < 4; p++) begin
        for (int operand_byte = 0; operand_byte < 2; operand_byte++) begin
          if (PAIR == 0 && lane == 0) begin
            coefficient[lane][p][operand_byte] =
                (p % 2 == 0) ? ACQ_TWIDDLE_W'(1 << ACQ_TWIDDLE_FRAC) : '0;
          end else if (p % 2 == 0) begin
            coefficient[lane][p][operand_byte] = cosine[copy_of(lane, p, operand_byte)];
          end else begin
            coefficient[lane][p][operand_byte] = sine[copy_of(lane, p, operand_byte)];
          end
        end
      end
    end
  end

  function automatic partial_t byte_of(input logic signed [ACQ_DATA_W-1:0] value,
                                       input logic upper);
    return upper ? partial_t'($signed(value[ACQ_DATA_W-1:HALF_W])) :
        partial_t'($signed({1'b0, value[HALF_W-1:0]}));
  endfunction

  // Index order: lane, product, operand byte, coefficient byte (1 upper)
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int p = 0; p < 4; p++) begin
        for (int operand_byte = 0; operand_byte < 2; operand_byte++) begin
          for (int coefficient_byte = 0; coefficient_byte < 2; coefficient_byte++) begin
            partial_q[lane][p][operand_byte][coefficient_byte] <=
                byte_of(operand_q[lane][p][coefficient_byte], 1'(operand_byte)) *
                byte_of(coefficient[lane][p][operand_byte], 1'(coefficient_byte));
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int p = 0; p < 4; p++) begin
        for (int operand_byte = 0; operand_byte < 2; operand_byte++) begin
          half_product_q[lane][p][operand_byte] <=
              (HALF_PRODUCT_W'(partial_q[lane][p][operand_byte][1]) <<< HALF_W)
              + HALF_PRODUCT_W'(partial_q[lane][p][operand_byte][0]);
        end
      end
    end
  end

  // The join of the halves is carry-split over two stages
  logic [            PRODUCT_LOW_W:0] product_low_q  [2][4];
  logic [PRODUCT_W-PRODUCT_LOW_W-1:0] product_upper_q[2][4];
  logic [PRODUCT_W-PRODUCT_LOW_W-1:0] product_lower_q[2][4];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int p = 0; p < 4; p++) begin
        logic [PRODUCT_W-1:0] upper;
        logic [PRODUCT_W-1:0] lower;
        upper = PRODUCT_W'(half_product_q[lane][p][1]) <<< HALF_W;
        lower = PRODUCT_W'(half_product_q[lane][p][0]);
        product_low_q[lane][p] <= {1'b0, upper[PRODUCT_LOW_W-1:0]} +
            {1'b0, lower[PRODUCT_LOW_W-1:0]};
        product_upper_q[lane][p] <= upper[PRODUCT_W-1:PRODUCT_LOW_W];
        product_lower_q[lane][p] <= lower[PRODUCT_W-1:PRODUCT_LOW_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int p = 0; p < 4; p++) begin
        product_q[lane][p] <= {
          product_upper_q[lane][p] + product_lower_q[lane][p] +
              (PRODUCT_W - PRODUCT_LOW_W)'(product_low_q[lane][p][PRODUCT_LOW_W]),
          product_low_q[lane][p][PRODUCT_LOW_W-1:0]
        };
      end
    end
  end

  // ==========================================================================
  // Sums, rounding and limit
  // ==========================================================================

  logic signed [SUM_W-1:0] sum_i_q[2];
  logic signed [SUM_W-1:0] sum_q_q[2];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (INVERSE) begin
        sum_i_q[lane] <= SUM_W'(product_q[lane][0]) - SUM_W'(product_q[lane][1]) + ROUND;
        sum_q_q[lane] <= SUM_W'(product_q[lane][2]) + SUM_W'(product_q[lane][3]) + ROUND;
      end else begin
        sum_i_q[lane] <= SUM_W'(product_q[lane][0]) + SUM_W'(product_q[lane][1]) + ROUND;
        sum_q_q[lane] <= SUM_W'(product_q[lane][2]) - SUM_W'(product_q[lane][3]) + ROUND;
      end
    end
  end

  acq_pair_t       rounded;
  logic      [3:0] component_limited;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      wide_t scaled_i;
      wide_t scaled_q;
      scaled_i                    = wide_t'(sum_i_q[lane] >>> ACQ_TWIDDLE_FRAC);
      scaled_q                    = wide_t'(sum_q_q[lane] >>> ACQ_TWIDDLE_FRAC);
      rounded[lane].i             = limit(scaled_i);
      rounded[lane].q             = limit(scaled_q);
      component_limited[2*lane]   = limited(scaled_i);
      component_limited[2*lane+1] = limited(scaled_q);
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================

  fft_tag_t  last_tag;
  fft_tag_t  out_q;
  acq_pair_t out_data_q;
  logic      frame_limited_q;
  logic      limited_now;

  assign last_tag    = tag_q[LATENCY-2];
  assign limited_now = last_tag.valid && (component_limited != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_q           <= '0;
      frame_limited_q <= 1'b0;
    end else begin
      out_q <= last_tag;
      if (last_tag.valid) begin
        frame_limited_q <= last_tag.first ? limited_now : (frame_limited_q || limited_now);
        out_q.saturated <= last_tag.saturated || limited_now
                         || (!last_tag.first && frame_limited_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    out_data_q <= rounded;
  end

  assign out_tag  = out_q;
  assign out_data = out_data_q;

endmodule
