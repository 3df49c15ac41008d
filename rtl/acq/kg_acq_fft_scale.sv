// ============================================================================
// kg_acq_fft_scale.sv : block-floating-point scaling stage
// ============================================================================

module kg_acq_fft_scale
  import kg_pkg::*;
  import kg_acq_fft_pkg::*;
#(
    parameter int ACTIVE_MIN_LOG2 = 0  // frames of fewer points skip the stage
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      clear,
    input  fft_tag_t  in_tag,
    input  acq_pair_t in_data,
    output fft_tag_t  out_tag,
    output acq_pair_t out_data
);

  localparam int MAGNITUDE_W = ACQ_DATA_W - 1;
  localparam int LAMBDA_W = ACQ_EXP_W + 1;
  localparam int CHOICE_W = ACQ_EXP_W + 2;

  // ==========================================================================
  // Level of the frame entering
  // ==========================================================================

  logic                   in_active;
  logic [MAGNITUDE_W-1:0] in_magnitude;
  logic [MAGNITUDE_W-1:0] level_bits;
  logic [MAGNITUDE_W-1:0] level_bits_q;
  logic [MAGNITUDE_W-1:0] final_bits_q;
  logic [  ACQ_EXP_W-1:0] final_exponent_q;
  logic                   final_valid_q;
  logic [   LAMBDA_W-1:0] lambda_q;

  if (ACTIVE_MIN_LOG2 == 0) begin : gen_always_active
    assign in_active = 1'b1;
  end else begin : gen_size_active
    assign in_active = in_tag.size_log2 >= ACQ_SIZE_W'(ACTIVE_MIN_LOG2);
  end

  // A negative component counts as its ones' complement
  always_comb begin
    in_magnitude = '0;
    for (int lane = 0; lane < 2; lane++) begin
      in_magnitude |= MAGNITUDE_W'(in_data[lane].i ^ {ACQ_DATA_W{in_data[lane].i[ACQ_DATA_W-1]}});
      in_magnitude |= MAGNITUDE_W'(in_data[lane].q ^ {ACQ_DATA_W{in_data[lane].q[ACQ_DATA_W-1]}});
    end
  end

  assign level_bits = in_tag.first ? in_magnitude : (level_bits_q | in_magnitude);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_bits_q     <= '0;
      final_bits_q     <= '0;
      final_exponent_q <= '0;
      final_valid_q    <= 1'b0;
      lambda_q         <= '0;
    end else begin
      final_valid_q <= in_tag.valid && in_tag.last && in_active;
      if (in_tag.valid && in_active) begin
        level_bits_q <= level_bits;
      end
      if (in_tag.valid && in_tag.last && in_active) begin
        final_bits_q     <= level_bits;
        final_exponent_q <= in_tag.exponent;
      end
      if (final_valid_q) begin
        lambda_q <= LAMBDA_W'(bit_length(final_bits_q)) + LAMBDA_W'(final_exponent_q);
      end
    end
  end

  function automatic logic [ACQ_LEVEL_W-1:0] bit_length(input logic [MAGNITUDE_W-1:0] bits);
    bit_length = '0;
    for (int i = 0; i < MAGNITUDE_W; i++) begin
      if (bits[i]) begin
        bit_length = ACQ_LEVEL_W'(i + 1);
      end
    end
  endfunction

  // ==========================================================================
  // Shift choice
  // ==========================================================================

  fft_tag_t                      tag_1_q;
  fft_tag_t                      tag_2_q;
  acq_pair_t                     data_1_q;
  acq_pair_t                     data_2_q;
  logic                          active_1_q;
  logic signed [   CHOICE_W-1:0] choice;
  logic        [ACQ_SHIFT_W-1:0] shift_next;
  logic        [ACQ_SHIFT_W-1:0] shift_q;

  // The choice for a frame is made as its first point reaches tag_1_q, two
  // cycles after the last point of the frame before has been measured.
  assign choice = CHOICE_W'(lambda_q) - CHOICE_W'(tag_1_q.exponent) - CHOICE_W'(ACQ_LEVEL_BITS);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      tag_1_q <= '0;
      tag_2_q <= '0;
    end else begin
      tag_1_q <= in_tag;
      tag_2_q <= tag_1_q;
    end
  end

  always_comb begin
    if (!active_1_q) begin
      shift_next = '0;
    end else if (tag_1_q.train) begin
      shift_next = ACQ_SHIFT_W'(ACQ_SHIFT_TRAIN);
    end else if (choice <= 0) begin
      shift_next = '0;
    end else if (choice >= CHOICE_W'(ACQ_SHIFT_MAX)) begin
      shift_next = ACQ_SHIFT_W'(ACQ_SHIFT_MAX);
    end else begin
      shift_next = ACQ_SHIFT_W'(choice);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_1_q <= 1'b0;
      shift_q    <= '0;
    end else begin
      active_1_q <= in_active;
      if (tag_1_q.valid && tag_1_q.first) begin
        shift_q <= shift_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    data_1_q <= in_data;
    data_2_q <= data_1_q;
  end

  // ==========================================================================
  // Shift, round half to even
  // ==========================================================================

  // A shift of 1 or 2 always lands inside the limit, so only an unshifted
  // -32,768 is limited. The flag therefore skips the rounding adder. The
  // shift is copied per component to keep each copy's fan-out low, and the
  // copies carry dont_touch so that synthesis keeps them apart.
  localparam logic signed [ACQ_DATA_W-1:0] DATA_MIN = {1'b1, {(ACQ_DATA_W - 1) {1'b0}}};

  (* dont_touch = "true" *)logic      [ACQ_SHIFT_W-1:0] component_shift_q [4];

  logic      [            3:0] component_limited;
  acq_pair_t                   shifted;

  always_ff @(posedge clk) begin
    for (int component = 0; component < 4; component++) begin
      if (!rst_n) begin
        component_shift_q[component] <= '0;
      end else if (tag_1_q.valid && tag_1_q.first) begin
        component_shift_q[component] <= shift_next;
      end
    end
  end

  function automatic logic signed [ACQ_DATA_W-1:0] round_shift(
      input logic signed [ACQ_DATA_W-1:0] value, input logic [ACQ_SHIFT_W-1:0] shift);
    logic signed [ACQ_DATA_W:0] wide;
    logic signed [ACQ_DATA_W:0] increment;
    /* verilator lint_off UNUSEDSIGNAL */
    // Every result fits the component, so its top bit is a copy of the sign
    logic signed [ACQ_DATA_W:0] result;
    /* verilator lint_on UNUSEDSIGNAL */
    wide = (ACQ_DATA_W + 1)'(value);
    case (shift)
      2'd1: begin
        increment = {{ACQ_DATA_W{1'b0}}, value[1]};
        result    = (wide + increment) >>> 1;
      end
      2'd2: begin
        increment = value[2] ? (ACQ_DATA_W + 1)'(2) : (ACQ_DATA_W + 1)'(1);
        result    = (wide + increment) >>> 2;
      end
      default: result = (value == DATA_MIN) ? wide + 1'b1 : wide;
    endcase
    return result[ACQ_DATA_W-1:0];
  endfunction

  function automatic logic unshifted_minimum(input logic signed [ACQ_DATA_W-1:0] value,
                                             input logic [ACQ_SHIFT_W-1:0] shift);
    return (shift != 2'd1) && (shift != 2'd2) && (value == DATA_MIN);
  endfunction

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      shifted[lane].i = round_shift(data_2_q[lane].i, component_shift_q[2*lane]);
      shifted[lane].q = round_shift(data_2_q[lane].q, component_shift_q[2*lane+1]);
      component_limited[2*lane] = unshifted_minimum(data_2_q[lane].i, component_shift_q[2*lane]);
      component_limited[2*lane+1] =
          unshifted_minimum(data_2_q[lane].q, component_shift_q[2*lane+1]);
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================

  fft_tag_t  out_q;
  acq_pair_t out_data_q;
  logic      frame_limited_q;
  logic      limited_now;

  assign limited_now = tag_2_q.valid && (component_limited != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_q           <= '0;
      frame_limited_q <= 1'b0;
    end else begin
      out_q          <= tag_2_q;
      out_q.exponent <= tag_2_q.exponent + ACQ_EXP_W'(shift_q);
      if (tag_2_q.valid) begin
        frame_limited_q <= tag_2_q.first ? limited_now : (frame_limited_q || limited_now);
        out_q.saturated <= tag_2_q.saturated || limited_now || (!tag_2_q.first && frame_limited_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    out_data_q <= shifted;
  end

  assign out_tag  = out_q;
  assign out_data = out_data_q;

endmodule
