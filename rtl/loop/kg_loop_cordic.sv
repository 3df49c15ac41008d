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

  // Add or subtract in two halves, the upper one summed for both carries, so
  // that the direction's fan-out and one 18-bit carry chain fit a cycle.
  localparam int HALF_W = CORDIC_W / 2;

  function automatic logic [CORDIC_W-1:0] add_or_subtract(
      input logic [CORDIC_W-1:0] a, input logic [CORDIC_W-1:0] b, input logic subtract);
    logic [CORDIC_W-1:0] operand;
    logic [HALF_W:0] low;
    logic [HALF_W-1:0] high_carry;
    logic [HALF_W-1:0] high_plain;
    operand    = subtract ? ~b : b;
    low        = {1'b0, a[HALF_W-1:0]} + {1'b0, operand[HALF_W-1:0]} + (HALF_W + 1)'(subtract);
    high_plain = a[CORDIC_W-1:HALF_W] + operand[CORDIC_W-1:HALF_W];
    high_carry = a[CORDIC_W-1:HALF_W] + operand[CORDIC_W-1:HALF_W] + 1'b1;
    return {low[HALF_W] ? high_carry : high_plain, low[HALF_W-1:0]};
  endfunction

  for (genvar step = 0; step < CORDIC_STEPS; step++) begin : gen_step
    localparam logic [ANGLE_W-1:0] UNIT = ANGLE_W'(1) << (15 - step);

    lane_t                      lane;
    logic signed [CORDIC_W-1:0] x_shifted;
    logic signed [CORDIC_W-1:0] y_shifted;
    logic                       rotate_down;
    logic        [ ANGLE_W-1:0] angle;

    if (step == 0) begin : gen_first
      assign lane = normal_q;
    end else begin : gen_next
      assign lane = step_q[step];
    end

    assign x_shifted   = lane.x >>> step;
    assign y_shifted   = lane.y >>> step;
    assign rotate_down = !lane.y[CORDIC_W-1];
    assign angle       = lane.linear ? UNIT : ATAN_TABLE[step];

    lane_t next;

    always_comb begin
      next   = lane;
      next.y = add_or_subtract(lane.y, x_shifted, rotate_down);
      next.z = rotate_down ? lane.z + angle : lane.z - angle;
      if (!lane.linear) begin
        next.x = add_or_subtract(lane.x, y_shifted, !rotate_down);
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

  assign last      = step_q[CORDIC_STEPS];
  assign phase_sum = last.z + ANGLE_W'(128);

  always_ff @(posedge clk) begin
    round_zero_q <= last.zero;
    round_tag_q <= last.tag;
    round_shift_q <= last.shift;
    phase_round_q <= phase_sum[ANGLE_W-1-:PHASE_W];
    magnitude_round_q <= (last.shift > 0) ? last.x + (CORDIC_W'(1) << (last.shift - 1'b1)) : last.x;
    if (last.z > QUOTIENT_MAX) begin
      quotient_q <= 16'(QUOTIENT_MAX);
    end else if (last.z < -QUOTIENT_MAX) begin
      quotient_q <= -16'(QUOTIENT_MAX);
    end else begin
      quotient_q <= 16'(last.z);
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
