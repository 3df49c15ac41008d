// ============================================================================
// kg_acq_spectrum_build.sv : exponent and 8-bit store of a code spectrum
// ============================================================================

module kg_acq_spectrum_build
  import kg_pkg::*;
#(
    parameter  int FFT_MAX_POINTS = DEFAULT_FFT_POINTS,
    localparam int WORD_ADDR_W    = $clog2(FFT_MAX_POINTS / 2)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                   start,
    input logic [WORD_ADDR_W-1:0] slot_base,

    kg_if_acq_frame.sink spectrum,

    output logic                   write_enable,
    output logic [WORD_ADDR_W-1:0] write_address,
    output logic [           63:0] write_data,

    output logic                 done,
    output logic [ACQ_EXP_W-1:0] exponent,
    output logic                 saturated
);

  localparam int PAIR_W = ACQ_LOG2_MAX - 1;
  localparam int CODE_POINT_W = 8;
  localparam int CODE_MAX = 127;
  localparam int LENGTH_W = $clog2(ACQ_DATA_W + 1);
  localparam int SHIFT_W = ACQ_EXP_W + 1;
  localparam int RIGHT_MAX = ACQ_DATA_W + 1;  // larger shifts give 0 as well
  localparam int LEFT_MAX = CODE_POINT_W;  // larger shifts saturate as well
  localparam int WIDE_W = ACQ_DATA_W + LEFT_MAX + 1;
  localparam int DELAY = 6;

  typedef logic [ACQ_DATA_W-1:0] magnitude_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  typedef enum logic [1:0] {
    STATE_IDLE    = 2'd0,
    STATE_MEASURE = 2'd1,
    STATE_STORE   = 2'd2
  } state_e;

  // ==========================================================================
  // Frame sequence
  // ==========================================================================

  state_e state_q;
  logic   measure_end;
  logic   store_take;

  assign measure_end = (state_q == STATE_MEASURE) && spectrum.valid && spectrum.last;
  assign store_take  = (state_q == STATE_STORE) && spectrum.valid;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state_q <= STATE_IDLE;
    end else begin
      case (state_q)
        STATE_IDLE: begin
          if (start) begin
            state_q <= STATE_MEASURE;
          end
        end
        STATE_MEASURE: begin
          if (measure_end) begin
            state_q <= STATE_STORE;
          end
        end
        default: begin
          if (store_take && spectrum.last) begin
            state_q <= STATE_IDLE;
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Largest component of the first frame
  // ==========================================================================

  function automatic magnitude_t magnitude(input logic signed [ACQ_DATA_W-1:0] value);
    return value[ACQ_DATA_W-1] ? magnitude_t'(-value) : magnitude_t'(value);
  endfunction

  function automatic magnitude_t larger(input magnitude_t first, input magnitude_t second);
    return (first > second) ? first : second;
  endfunction

  logic                       measure_valid_q;
  logic                       measure_last_q;
  magnitude_t [          1:0] lane_largest_q;
  magnitude_t                 largest_q;
  logic                       largest_ready_q;
  logic       [ACQ_EXP_W-1:0] first_exponent_q;
  logic                       saturated_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      measure_valid_q <= 1'b0;
    end else begin
      measure_valid_q <= (state_q == STATE_MEASURE) && spectrum.valid;
    end
  end

  always_ff @(posedge clk) begin
    measure_last_q <= spectrum.last;
    for (int lane = 0; lane < 2; lane++) begin
      lane_largest_q[lane] <=
          larger(magnitude(spectrum.sample[lane].i), magnitude(spectrum.sample[lane].q));
    end
    if ((state_q == STATE_MEASURE) && spectrum.valid && spectrum.first) begin
      first_exponent_q <= spectrum.exponent;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      largest_q       <= '0;
      largest_ready_q <= 1'b0;
    end else if (measure_valid_q) begin
      largest_q       <= larger(largest_q, larger(lane_largest_q[0], lane_largest_q[1]));
      largest_ready_q <= measure_last_q;
    end else begin
      largest_ready_q <= 1'b0;
    end
  end

  // Either frame may carry the saturation flag
  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      saturated_q <= 1'b0;
    end else if (spectrum.valid && spectrum.last && (state_q != STATE_IDLE)) begin
      saturated_q <= saturated_q || spectrum.saturated;
    end
  end

  // ==========================================================================
  // Slot exponent
  // ==========================================================================

  // The second frame is stored at e_1 + max(b - 7, 0), with b the bit
  // length of the largest component, and the slot keeps that exponent less
  // the replica scale. It is ready four cycles after the first frame ends,
  // while the second frame waits in the delay line.
  logic [ LENGTH_W-1:0] length;
  logic [ACQ_EXP_W-1:0] stored_exponent_q;
  logic [  SHIFT_W-1:0] shift_q;

  always_comb begin
    length = '0;
    for (int bit_index = 0; bit_index < ACQ_DATA_W; bit_index++) begin
      if (largest_q[bit_index]) begin
        length = LENGTH_W'(bit_index + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (largest_ready_q) begin
      stored_exponent_q <= first_exponent_q +
          ((length > LENGTH_W'(CODE_POINT_W - 1)) ? ACQ_EXP_W'(length - LENGTH_W'(CODE_POINT_W - 1)) :
          '0);
    end
  end

  // ==========================================================================
  // Second frame: shift, round and clamp
  // ==========================================================================

  logic      [    DELAY-1:0] delay_valid_q;
  acq_pair_t                 delay_sample_q    [DELAY];
  logic      [    DELAY-1:0] delay_first_q;
  logic      [ACQ_EXP_W-1:0] second_exponent_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[DELAY-2:0], store_take};
    end
  end

  always_ff @(posedge clk) begin
    delay_sample_q[0] <= spectrum.sample;
    delay_first_q     <= {delay_first_q[DELAY-2:0], spectrum.first};
    for (int stage = 1; stage < DELAY; stage++) begin
      delay_sample_q[stage] <= delay_sample_q[stage-1];
    end
    if (store_take && spectrum.first) begin
      second_exponent_q <= spectrum.exponent;
    end
  end

  // q = e_c - e_2, taken once both are known, and split into a right
  // shift with rounding or a left shift, each limited where the result no
  // longer changes
  localparam int RIGHT_W = $clog2(RIGHT_MAX + 1);
  localparam int LEFT_W = $clog2(LEFT_MAX + 1);

  logic [RIGHT_W-1:0]                   right_next;
  logic [SHIFT_W-1:0]                   left_full;

  // The shift settings select every bit of the four components, so they
  // are registered once per component. The copies carry dont_touch so that
  // synthesis keeps them apart.
  (* dont_touch = "true" *)
  logic [        1:0][1:0]              right;
  (* dont_touch = "true" *)
  logic [        1:0][1:0][RIGHT_W-1:0] right_early;
  (* dont_touch = "true" *)
  logic [        1:0][1:0][ LEFT_W-1:0] left_amount;

  always_ff @(posedge clk) begin
    if (delay_valid_q[DELAY-3] && delay_first_q[DELAY-3]) begin
      shift_q <= {1'b0, stored_exponent_q} - {1'b0, second_exponent_q};
    end
  end

  assign left_full  = -shift_q;
  assign right_next = (shift_q > SHIFT_W'(RIGHT_MAX)) ? RIGHT_W'(RIGHT_MAX) : shift_q[RIGHT_W-1:0];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int part = 0; part < 2; part++) begin
        right[lane][part] <= !shift_q[SHIFT_W-1] && (shift_q != '0);
        right_early[lane][part] <= right_next - 1'b1;
        left_amount[lane][part]  <= (left_full > SHIFT_W'(LEFT_MAX)) ? LEFT_W'(LEFT_MAX) :
            left_full[LEFT_W-1:0];
      end
    end
  end

  function automatic logic [CODE_POINT_W-1:0] clamp(input wide_t value);
    if (value > wide_t'(CODE_MAX)) begin
      return CODE_POINT_W'(CODE_MAX);
    end else if (value < -wide_t'(CODE_MAX)) begin
      return CODE_POINT_W'(-CODE_MAX);
    end
    return CODE_POINT_W'(value);
  endfunction

  wide_t [1:0][1:0]                   rounded_q;
  wide_t [1:0][1:0]                   shifted_q;
  logic                               shifted_valid_q;
  logic                               shifted_first_q;
  logic  [1:0][1:0][CODE_POINT_W-1:0] code_q;
  logic                               code_valid_q;
  logic                               code_first_q;
  logic                               rounded_valid_q;
  logic                               rounded_first_q;

  // A right shift by r with rounding, (v + 2^(r-1)) >> r, is taken as a
  // shift by r - 1, an increment and a shift by one, to keep a wide adder
  // off the first stage.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int part = 0; part < 2; part++) begin
        wide_t value;
        value = (part == 0) ? wide_t'(delay_sample_q[DELAY-1][lane].i) :
            wide_t'(delay_sample_q[DELAY-1][lane].q);
        if (right[lane][part]) begin
          rounded_q[lane][part] <= value >>> right_early[lane][part];
        end else begin
          rounded_q[lane][part] <= value <<< left_amount[lane][part];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int part = 0; part < 2; part++) begin
        logic signed [ACQ_DATA_W-1:0] halved;
        halved = ACQ_DATA_W'((rounded_q[lane][part][ACQ_DATA_W:0] + 1'b1) >> 1);
        shifted_q[lane][part] <= right[lane][part] ? wide_t'(halved) : rounded_q[lane][part];
        code_q[lane][part] <= clamp(shifted_q[lane][part]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rounded_valid_q <= 1'b0;
      shifted_valid_q <= 1'b0;
      code_valid_q    <= 1'b0;
    end else begin
      rounded_valid_q <= delay_valid_q[DELAY-1];
      shifted_valid_q <= rounded_valid_q;
      code_valid_q    <= shifted_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    rounded_first_q <= delay_first_q[DELAY-1];
    shifted_first_q <= rounded_first_q;
    code_first_q    <= shifted_first_q;
  end

  // ==========================================================================
  // Cache words, four points
  // ==========================================================================

  logic [     PAIR_W-1:0] pair_q;
  logic [     PAIR_W-1:0] pair_now;
  logic [           31:0] low_points_q;
  logic                   write_q;
  logic [WORD_ADDR_W-1:0] write_address_q;
  logic [           63:0] write_data_q;
  logic [     PAIR_W-1:0] pair_last;
  logic [ ACQ_SIZE_W-1:0] size_log2_q;

  always_ff @(posedge clk) begin
    if (store_take && spectrum.first) begin
      size_log2_q <= spectrum.size_log2;
    end
  end

  assign pair_now  = code_first_q ? '0 : pair_q;
  assign pair_last = PAIR_W'((1 << (size_log2_q - 1'b1)) - 1);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pair_q  <= '0;
      write_q <= 1'b0;
      done    <= 1'b0;
    end else begin
      write_q <= code_valid_q && pair_now[0];
      done    <= code_valid_q && (pair_now == pair_last);
      if (code_valid_q) begin
        pair_q <= pair_now + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (code_valid_q && !pair_now[0]) begin
      low_points_q <= {code_q[1][1], code_q[1][0], code_q[0][1], code_q[0][0]};
    end
    if (code_valid_q && pair_now[0]) begin
      write_address_q <= slot_base + WORD_ADDR_W'(pair_now >> 1);
      write_data_q    <= {code_q[1][1], code_q[1][0], code_q[0][1], code_q[0][0], low_points_q};
    end
  end

  assign write_enable  = write_q;
  assign write_address = write_address_q;
  assign write_data    = write_data_q;
  assign exponent      = stored_exponent_q - ACQ_EXP_W'(ACQ_REPLICA_SCALE);
  assign saturated     = saturated_q;

endmodule
