// ============================================================================
// kg_loop_cordic.sv : pipelined CORDIC, circular vectoring and division
// ============================================================================

module kg_loop_cordic
  import kg_pkg::*;
  import kg_loop_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       in_valid,
    input logic                       in_linear,
    input cordic_tag_e                in_tag,
    input logic signed [CORDIC_W-1:0] in_x,
    input logic signed [CORDIC_W-1:0] in_y,

    output logic                          out_valid,
    output cordic_tag_e                   out_tag,
    output logic signed [    PHASE_W-1:0] out_phase,
    output logic        [MAGNITUDE_W-1:0] out_magnitude,
    output logic signed [           15:0] out_quotient
);

  localparam int SHIFT_W = 7;
  localparam int LENGTH_W = 7;
  localparam logic [ANGLE_W-1:0] HALF_CYCLE = ANGLE_W'(1) << (ANGLE_W - 1);
  localparam logic signed [ANGLE_W-1:0] QUOTIENT_MAX = ANGLE_W'(32767);

  typedef struct packed {
    logic                       linear;
    logic                       zero;
    cordic_tag_e                tag;
    logic signed [CORDIC_W-1:0] x;
    logic signed [CORDIC_W-1:0] y;
    logic signed [ANGLE_W-1:0]  z;
    logic                       z_down;  // sign of the angle still to be added to z
    logic signed [SHIFT_W-1:0]  shift;
  } lane_t;

  // ==========================================================================
  // Valid chain
  // ==========================================================================

  logic [CORDIC_LATENCY-1:0] valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[CORDIC_LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = valid_q[CORDIC_LATENCY-1];

  // ==========================================================================
  // Quadrant
  // ==========================================================================

  lane_t                      quadrant_q;
  logic        [CORDIC_W-1:0] other_q;
  logic signed [CORDIC_W-1:0] minus_x;
  logic signed [CORDIC_W-1:0] minus_y;

  assign minus_x = -in_x;
  assign minus_y = -in_y;

  // A vector in the left half-plane is turned by half a cycle, so that the
  // iterations start with x at or above zero.
  lane_t                quadrant;
  logic  [CORDIC_W-1:0] other;

  always_comb begin
    quadrant        = '0;
    quadrant.linear = in_linear;
    quadrant.tag    = in_tag;
    if (in_linear) begin
      quadrant.zero = (in_x == '0);
      quadrant.x    = in_x;
      quadrant.y    = in_y;
      other         = '0;
    end else begin
      quadrant.zero = (in_x == '0) && (in_y == '0);
      quadrant.x    = in_x[CORDIC_W-1] ? minus_x : in_x;
      quadrant.y    = in_x[CORDIC_W-1] ? minus_y : in_y;
      quadrant.z    = in_x[CORDIC_W-1] ? HALF_CYCLE : '0;
      other         = in_y[CORDIC_W-1] ? minus_y : in_y;
    end
  end

  always_ff @(posedge clk) begin
    quadrant_q <= quadrant;
    other_q    <= other;
  end

  // ==========================================================================
  // Normalization
  // ==========================================================================

  lane_t                largest_lane_q;
  logic  [CORDIC_W-1:0] largest_q;
  lane_t                length_lane_q;
  logic  [LENGTH_W-1:0] length_q;
  lane_t                normal_q;

  always_ff @(posedge clk) begin
    largest_lane_q <= quadrant_q;
    largest_q      <= (quadrant_q.x >= other_q) ? quadrant_q.x : other_q;
  end

  always_ff @(posedge clk) begin
    length_lane_q <= largest_lane_q;
    length_q      <= bit_length(64'(largest_q));
  end

  // The largest of |x| and |y| is brought to [2^31, 2^32). Only a division
  // of sums above 2^32 shifts right.
  logic signed [SHIFT_W-1:0] left;
  logic        [SHIFT_W-1:0] right;

  assign left  = SHIFT_W'(32) - SHIFT_W'(length_q);
  assign right = -left;

  lane_t normal;

  always_comb begin
    normal       = length_lane_q;
    normal.shift = left;
    if (left[SHIFT_W-1]) begin
      normal.x = length_lane_q.x >>> right;
      normal.y = length_lane_q.y >>> right;
    end else begin
      normal.x = length_lane_q.x <<< left;
      normal.y = length_lane_q.y <<< left;
    end
  end

  always_ff @(posedge clk) begin
    normal_q <= normal;
  end

  // ==========================================================================
  // Iterations
  // ==========================================================================

  lane_t step_q[1:CORDIC_STEPS];

  // Angle of a step, in the units of the mode
  function automatic logic [ANGLE_W-1:0] step_angle(input int step, input logic linear);
    return linear ? ANGLE_W'(1) << (15 - step) : ATAN_TABLE[step];
  endfunction

  // The angle of each step is added one stage later, from a copy of the
  // step's direction. This takes the angle adders off the sign of y, whose
  // fan-out to the x and y adders already fills most of the cycle.
  //
  // Both the sum and the difference are formed, and the direction only picks
  // one, so its fan-out runs beside the carry chains instead of ahead of
  // them. Each of the four adds is split into halves, with the upper half
  // formed for both carries and picked by the carry of the lower half. The
  // keep attributes stop synthesis from folding the pairs back into one
  // add-subtract with the direction at its inputs, and the halves back into
  // one carry chain.
  localparam int LOW_W = CORDIC_W / 2;
  localparam int HIGH_W = CORDIC_W - LOW_W;

  for (genvar step = 0; step < CORDIC_STEPS; step++) begin : gen_step
    lane_t                                    lane;
    logic signed [CORDIC_W-1:0]               x_shifted;
    logic signed [CORDIC_W-1:0]               y_shifted;
    logic        [         3:0][CORDIC_W-1:0] augend;
    logic        [         3:0][CORDIC_W-1:0] addend;
    logic        [         3:0]               carry_in;
    logic        [         3:0][CORDIC_W-1:0] sum;
    logic signed [CORDIC_W-1:0]               x_plus;
    logic signed [CORDIC_W-1:0]               x_minus;
    logic signed [CORDIC_W-1:0]               y_plus;
    logic signed [CORDIC_W-1:0]               y_minus;
    logic                                     rotate_down;
    logic        [ ANGLE_W-1:0]               z_next;

    if (step == 0) begin : gen_first
      assign lane   = normal_q;
      assign z_next = lane.z;
    end else begin : gen_next
      assign lane = step_q[step];
      assign z_next = lane.z_down ? lane.z + step_angle(
          step - 1, lane.linear
      ) : lane.z - step_angle(
          step - 1, lane.linear
      );
    end

    assign x_shifted   = lane.x >>> step;
    assign y_shifted   = lane.y >>> step;
    assign rotate_down = !lane.y[CORDIC_W-1];

    // Operands, a difference as the sum with the complement and a carry in
    assign augend[0]   = lane.x;
    assign addend[0]   = y_shifted;
    assign carry_in[0] = 1'b0;
    assign augend[1]   = lane.x;
    assign addend[1]   = ~y_shifted;
    assign carry_in[1] = 1'b1;
    assign augend[2]   = lane.y;
    assign addend[2]   = x_shifted;
    assign carry_in[2] = 1'b0;
    assign augend[3]   = lane.y;
    assign addend[3]   = ~x_shifted;
    assign carry_in[3] = 1'b1;

    for (genvar index = 0; index < 4; index++) begin : gen_add
      (* keep *) logic [LOW_W:0] low;
      (* keep *) logic [HIGH_W-1:0] high_carry0;
      (* keep *) logic [HIGH_W-1:0] high_carry1;

      assign low = {1'b0, augend[index][LOW_W-1:0]} + {1'b0, addend[index][LOW_W-1:0]} +
          (LOW_W + 1)'(carry_in[index]);
      assign high_carry0 = augend[index][CORDIC_W-1:LOW_W] + addend[index][CORDIC_W-1:LOW_W];
      assign high_carry1 = augend[index][CORDIC_W-1:LOW_W] + addend[index][CORDIC_W-1:LOW_W] +
          HIGH_W'(1);
      assign sum[index] = {(low[LOW_W] ? high_carry1 : high_carry0), low[LOW_W-1:0]};
    end

    assign x_plus  = sum[0];
    assign x_minus = sum[1];
    assign y_plus  = sum[2];
    assign y_minus = sum[3];

    lane_t next;

    always_comb begin
      next        = lane;
      next.y      = rotate_down ? y_minus : y_plus;
      next.z      = z_next;
      next.z_down = rotate_down;
      if (!lane.linear) begin
        next.x = rotate_down ? x_plus : x_minus;
      end
    end

    always_ff @(posedge clk) begin
      step_q[step+1] <= next;
    end
  end

  // ==========================================================================
  // Rounding and output
  // ==========================================================================

  logic                       round_zero_q;
  cordic_tag_e                round_tag_q;
  logic signed [ SHIFT_W-1:0] round_shift_q;
  logic        [ PHASE_W-1:0] phase_round_q;
  logic        [CORDIC_W-1:0] magnitude_round_q;
  logic signed [        15:0] quotient_q;

  lane_t                      last;
  logic        [ ANGLE_W-1:0] phase_sum;

  logic        [ ANGLE_W-1:0] angle_sum;

  assign last = step_q[CORDIC_STEPS];
  assign angle_sum = last.z_down ? last.z + step_angle(
      CORDIC_STEPS - 1, last.linear
  ) : last.z - step_angle(
      CORDIC_STEPS - 1, last.linear
  );
  assign phase_sum = angle_sum + ANGLE_W'(128);

  always_ff @(posedge clk) begin
    round_zero_q <= last.zero;
    round_tag_q <= last.tag;
    round_shift_q <= last.shift;
    phase_round_q <= phase_sum[ANGLE_W-1-:PHASE_W];
    magnitude_round_q <= (last.shift > 0) ? last.x + (CORDIC_W'(1) << (last.shift - 1'b1)) : last.x;
    if ($signed(angle_sum) > QUOTIENT_MAX) begin
      quotient_q <= 16'(QUOTIENT_MAX);
    end else if ($signed(angle_sum) < -QUOTIENT_MAX) begin
      quotient_q <= -16'(QUOTIENT_MAX);
    end else begin
      quotient_q <= 16'(angle_sum);
    end
  end

  always_ff @(posedge clk) begin
    out_tag <= round_tag_q;
    if (round_zero_q) begin
      out_phase     <= '0;
      out_magnitude <= '0;
      out_quotient  <= '0;
    end else begin
      out_phase     <= phase_round_q;
      out_magnitude <= MAGNITUDE_W'(magnitude_round_q >> round_shift_q);
      out_quotient  <= quotient_q;
    end
  end

endmodule
