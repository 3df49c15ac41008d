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

  // The largest of |x| and |y| is brought to [2^31, 2^32). Only a division
  // of sums above 2^32 shifts right. The larger magnitude has the bit length
  // of the OR of both, so no compare is needed ahead of the priority encoder.
  // The shift is taken in two stages, whole bytes first, so that neither has
  // the shift amount's wide fan-out ahead of a full barrel shifter.
  localparam int OPERANDS = 2;

  lane_t                     length_lane_q;
  logic        [SHIFT_W-1:0] length;
  logic signed [SHIFT_W-1:0] left;
  logic signed [SHIFT_W-1:0] left_q;
  lane_t                     coarse_q;
  lane_t                     normal_q;

  // Each operand's shifter reads its own copy of the shift controls, the
  // right shift apart from the left. One register driving both shifters
  // through its negation was the slowest path of the unit. The copies are
  // kept apart by dont_touch, or synthesis merges them.
  (* dont_touch = "true" *)
  logic                      right_q     [OPERANDS];
  (* dont_touch = "true" *)
  logic        [SHIFT_W-1:0] right_by_q  [OPERANDS];
  (* dont_touch = "true" *)
  logic        [SHIFT_W-1:0] left_bytes_q[OPERANDS];

  assign length = SHIFT_W'(bit_length(64'(quadrant_q.x | other_q)));
  assign left   = SHIFT_W'(32) - length;

  always_ff @(posedge clk) begin
    length_lane_q <= quadrant_q;
    left_q        <= left;
    for (int operand = 0; operand < OPERANDS; operand++) begin
      right_q[operand]      <= left[SHIFT_W-1];
      right_by_q[operand]   <= length - SHIFT_W'(32);
      left_bytes_q[operand] <= {left[SHIFT_W-1:3], 3'b000};
    end
  end

  // Coarse step, the whole right shift or the left shift in bytes
  lane_t coarse;

  always_comb begin
    coarse       = length_lane_q;
    coarse.shift = left_q;
    coarse.x     = right_q[0] ? length_lane_q.x >>> right_by_q[0] :
        length_lane_q.x <<< left_bytes_q[0];
    coarse.y     = right_q[1] ? length_lane_q.y >>> right_by_q[1] :
        length_lane_q.y <<< left_bytes_q[1];
  end

  always_ff @(posedge clk) begin
    coarse_q <= coarse;
  end

  // Fine step, the left shift of up to seven bits
  lane_t normal;

  always_comb begin
    normal = coarse_q;
    if (!coarse_q.shift[SHIFT_W-1]) begin
      normal.x = coarse_q.x <<< coarse_q.shift[2:0];
      normal.y = coarse_q.y <<< coarse_q.shift[2:0];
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

  // The angle adds are split in halves in the same way
  localparam int ANGLE_LOW_W = ANGLE_W / 2;
  localparam int ANGLE_HIGH_W = ANGLE_W - ANGLE_LOW_W;

  // The angle of each step is added one stage later, from a copy of the
  // step's direction. This takes the angle adders off the sign of y, whose
  // fan-out to the x and y adders already fills most of the cycle.
  //
  // Both the sum and the difference are formed, and the direction only picks
  // one, so its fan-out runs beside the carry chains instead of ahead of
  // them. Each of the four adds is split into thirds, with the upper two
  // formed for both carries and picked by the carry of the one below. The
  // keep attributes stop synthesis from folding the pairs back into one
  // add-subtract with the direction at its inputs, and the thirds back into
  // one carry chain.
  localparam int LOW_W = CORDIC_W / 3;
  localparam int MID_W = CORDIC_W / 3;
  localparam int HIGH_W = CORDIC_W - LOW_W - MID_W;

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
      logic [ANGLE_W-1:0] angle_operand;

      (* keep *) logic [ANGLE_LOW_W:0] angle_low;
      (* keep *) logic [ANGLE_HIGH_W-1:0] angle_high_carry0;
      (* keep *) logic [ANGLE_HIGH_W-1:0] angle_high_carry1;

      assign lane = step_q[step];
      assign angle_operand = lane.z_down ? step_angle(
          step - 1, lane.linear
      ) : -step_angle(
          step - 1, lane.linear
      );
      assign angle_low = {1'b0, lane.z[ANGLE_LOW_W-1:0]} + {1'b0, angle_operand[ANGLE_LOW_W-1:0]};
      assign angle_high_carry0 = lane.z[ANGLE_W-1:ANGLE_LOW_W] +
          angle_operand[ANGLE_W-1:ANGLE_LOW_W];
      assign angle_high_carry1 = lane.z[ANGLE_W-1:ANGLE_LOW_W] +
          angle_operand[ANGLE_W-1:ANGLE_LOW_W] + ANGLE_HIGH_W'(1);
      assign z_next = {
        angle_low[ANGLE_LOW_W] ? angle_high_carry1 : angle_high_carry0, angle_low[ANGLE_LOW_W-1:0]
      };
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
      (* keep *) logic [MID_W:0] mid_carry0;
      (* keep *) logic [MID_W:0] mid_carry1;
      (* keep *) logic [HIGH_W-1:0] high_carry0;
      (* keep *) logic [HIGH_W-1:0] high_carry1;
      logic mid_carry;

      assign low = {1'b0, augend[index][LOW_W-1:0]} + {1'b0, addend[index][LOW_W-1:0]} +
          (LOW_W + 1)'(carry_in[index]);
      assign mid_carry0 = {1'b0, augend[index][LOW_W+:MID_W]} + {1'b0, addend[index][LOW_W+:MID_W]};
      assign mid_carry1 = {1'b0, augend[index][LOW_W+:MID_W]} + {1'b0, addend[index][LOW_W+:MID_W]} +
          (MID_W + 1)'(1);
      assign high_carry0 = augend[index][CORDIC_W-1-:HIGH_W] + addend[index][CORDIC_W-1-:HIGH_W];
      assign high_carry1 = augend[index][CORDIC_W-1-:HIGH_W] + addend[index][CORDIC_W-1-:HIGH_W] +
          HIGH_W'(1);
      assign mid_carry = low[LOW_W] ? mid_carry1[MID_W] : mid_carry0[MID_W];
      assign sum[index] = {
        (mid_carry ? high_carry1 : high_carry0),
        (low[LOW_W] ? mid_carry1[MID_W-1:0] : mid_carry0[MID_W-1:0]),
        low[LOW_W-1:0]
      };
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

  logic                          round_zero_q;
  cordic_tag_e                   round_tag_q;
  logic        [    ANGLE_W-1:0] angle_q;
  logic        [MAGNITUDE_W-1:0] magnitude_shifted_q;
  logic                          magnitude_round_q;

  lane_t                         last;
  logic        [           63:0] last_x_wide;
  logic        [    ANGLE_W-1:0] angle_sum;
  logic                          angle_high;
  logic                          angle_low;

  assign last = step_q[CORDIC_STEPS];
  assign last_x_wide = 64'(last.x);
  logic [ANGLE_W-1:0] last_operand;

  (* keep *) logic [ANGLE_LOW_W:0] last_low;
  (* keep *) logic [ANGLE_HIGH_W-1:0] last_high_carry0;
  (* keep *) logic [ANGLE_HIGH_W-1:0] last_high_carry1;

  assign last_operand = last.z_down ? step_angle(
      CORDIC_STEPS - 1, last.linear
  ) : -step_angle(
      CORDIC_STEPS - 1, last.linear
  );
  assign last_low = {1'b0, last.z[ANGLE_LOW_W-1:0]} + {1'b0, last_operand[ANGLE_LOW_W-1:0]};
  assign last_high_carry0 = last.z[ANGLE_W-1:ANGLE_LOW_W] + last_operand[ANGLE_W-1:ANGLE_LOW_W];
  assign last_high_carry1 = last.z[ANGLE_W-1:ANGLE_LOW_W] + last_operand[ANGLE_W-1:ANGLE_LOW_W] +
      ANGLE_HIGH_W'(1);
  assign angle_sum = {
    last_low[ANGLE_LOW_W] ? last_high_carry1 : last_high_carry0, last_low[ANGLE_LOW_W-1:0]
  };

  // The magnitude is rounded as floor(x / 2^s) plus bit s - 1 of x, and the
  // phase as z[23:8] plus z[7], so each needs a short increment only. A
  // negative shift, which only a division has, leaves no magnitude.
  always_ff @(posedge clk) begin
    round_zero_q        <= last.zero;
    round_tag_q         <= last.tag;
    angle_q             <= angle_sum;
    magnitude_shifted_q <= MAGNITUDE_W'(last.x >> last.shift);
    magnitude_round_q   <= (last.shift > 0) && last_x_wide[6'(last.shift)-6'd1];
  end

  // The quotient is limited to +-32767
  assign angle_high = !angle_q[ANGLE_W-1] && angle_q[ANGLE_W-2:15] != '0;
  assign angle_low  = angle_q[ANGLE_W-1] && (angle_q[ANGLE_W-2:15] != '1 || angle_q[14:0] == '0);

  always_ff @(posedge clk) begin
    out_tag <= round_tag_q;
    if (round_zero_q) begin
      out_phase     <= '0;
      out_magnitude <= '0;
      out_quotient  <= '0;
    end else begin
      out_phase     <= angle_q[ANGLE_W-1-:PHASE_W] + PHASE_W'(angle_q[7]);
      out_magnitude <= magnitude_shifted_q + MAGNITUDE_W'(magnitude_round_q);
      if (angle_high) begin
        out_quotient <= 16'(QUOTIENT_MAX);
      end else if (angle_low) begin
        out_quotient <= -16'(QUOTIENT_MAX);
      end else begin
        out_quotient <= 16'(angle_q);
      end
    end
  end

endmodule
