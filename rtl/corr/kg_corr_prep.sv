// ============================================================================
// kg_corr_prep.sv : job preparation while the previous job runs
// ============================================================================

module kg_corr_prep
  import kg_pkg::*;
  import kg_corr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,

    input logic [CODE_LENGTH_W-1:0] length,
    input logic [              7:0] periods,
    input logic [              7:0] pilot_secondary_length,
    input logic [              7:0] data_secondary_length,

    input logic [CODE_LENGTH_W-1:0] chip,
    input logic [     PERIOD_W-1:0] period,
    input logic [  SECONDARY_W-1:0] pilot_secondary,
    input logic [  SECONDARY_W-1:0] data_secondary,
    input logic                     lengthened,
    input logic [  CHIP_FRAC_W-1:0] fraction,
    input logic [             31:0] code_rate,
    input logic [             31:0] carrier_rate,
    input logic [             31:0] new_code_rate,
    input logic [             31:0] new_carrier_rate,

    input logic                     update_at_start,
    input logic                     slew_at_start,
    input logic [CODE_LENGTH_W-1:0] slew_chip,
    input logic [     PERIOD_W-1:0] slew_period,
    input logic                     slew_lengthened,
    input logic [              7:0] slew_fraction,
    input logic [  SECONDARY_W-1:0] slew_pilot_move,
    input logic [  SECONDARY_W-1:0] slew_data_move,

    output logic                      done,
    output logic  [             11:0] boundary_samples,
    output mult_t [        MULTS-1:0] code_mult,
    output mult_t [        MULTS-1:0] carrier_mult,
    output mult_t [        MULTS-1:0] new_code_mult,
    output mult_t [        MULTS-1:0] new_carrier_mult,
    output logic  [CODE_LENGTH_W-1:0] tail_chip,
    output logic  [CODE_LENGTH_W-1:0] slew_tail_chip,
    output logic  [  SECONDARY_W-1:0] slew_pilot_tail,
    output logic  [  SECONDARY_W-1:0] slew_data_tail
);

  localparam int HALF_W = MULT_W / 2;
  localparam int DISTANCE_W = 23;  // chips to the epoch end, up to 2 x 255 x 16,383
  localparam int PRODUCT_LOW_W = 12;
  localparam int QUOTIENT_W = 12;  // bit 11 set means no end within 2,048 samples
  localparam int REMAINDER_W = 43;
  localparam int REM_LOW_W = 22;
  localparam logic [11:0] NO_BOUNDARY = 12'hFFF;

  // ==========================================================================
  // Effective start point
  // ==========================================================================

  // A slew at the start sample replaces the position before the distance to
  // the epoch end is measured.
  logic [     PERIOD_W-1:0] start_period;
  logic [CODE_LENGTH_W-1:0] start_chip;
  logic [    CHIP_FRAC_W:0] start_fraction;
  logic                     start_lengthened;
  logic [             31:0] start_rate;
  logic [     PERIOD_W-1:0] end_period;

  assign start_period = slew_at_start ? slew_period : period;
  assign start_chip = slew_at_start ? slew_chip : chip;
  assign start_fraction   = slew_at_start ? ({1'b0, fraction} + {1'b0, slew_fraction, 24'd0}) :
      {1'b0, fraction};
  assign start_lengthened = slew_at_start ? slew_lengthened : lengthened;
  assign start_rate = update_at_start ? new_code_rate : code_rate;
  assign end_period = start_lengthened ? {periods, 1'b0} : PERIOD_W'(periods);

  // ==========================================================================
  // Lane multiples
  // ==========================================================================

  // k times each rate, accumulated in two halves. The upper half of
  // multiple k is formed one cycle after its lower half.
  logic  [3:0]             mult_step_q;
  logic  [3:0][HALF_W-1:0] low_q;
  logic  [3:0]             low_carry_q;
  logic  [3:0][HALF_W-1:0] high_q;
  logic  [3:0][MULT_W-1:0] rate_wide;
  mult_t [3:0][ MULTS-1:0] table_q;
  logic                    mult_done;

  assign rate_wide[0] = MULT_W'(code_rate);
  assign rate_wide[1] = MULT_W'(signed'(carrier_rate));
  assign rate_wide[2] = MULT_W'(new_code_rate);
  assign rate_wide[3] = MULT_W'(signed'(new_carrier_rate));
  assign mult_done    = (mult_step_q == 4'(MULTS + 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mult_step_q <= 4'(MULTS + 1);
    end else if (start) begin
      mult_step_q <= '0;
    end else if (!mult_done) begin
      mult_step_q <= mult_step_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int rate = 0; rate < 4; rate++) begin
      if (start) begin
        low_q[rate]       <= '0;
        low_carry_q[rate] <= 1'b0;
        high_q[rate]      <= '0;
      end else if (!mult_done) begin
        {low_carry_q[rate], low_q[rate]} <= {1'b0, low_q[rate]} + {1'b0, rate_wide[rate][HALF_W-1:0]};
        if (mult_step_q != '0) begin
          high_q[rate] <= high_q[rate] + rate_wide[rate][MULT_W-1:HALF_W] + HALF_W'(low_carry_q[rate]);
          table_q[rate][mult_step_q-1][MULT_W-1:HALF_W] <= high_q[rate] +
              rate_wide[rate][MULT_W-1:HALF_W] + HALF_W'(low_carry_q[rate]);
        end
        if (mult_step_q < 4'(MULTS)) begin
          table_q[rate][mult_step_q][HALF_W-1:0] <= low_q[rate] + rate_wide[rate][HALF_W-1:0];
        end
      end
    end
  end

  // Entry k holds (k + 1) times the rate. Entry 0 of the outputs is zero.
  always_comb begin
    for (int lanes = 0; lanes < MULTS; lanes++) begin
      code_mult[lanes]        = (lanes == 0) ? '0 : table_q[0][lanes-1];
      carrier_mult[lanes]     = (lanes == 0) ? '0 : table_q[1][lanes-1];
      new_code_mult[lanes]    = (lanes == 0) ? '0 : table_q[2][lanes-1];
      new_carrier_mult[lanes] = (lanes == 0) ? '0 : table_q[3][lanes-1];
    end
  end

  // ==========================================================================
  // Distance to the epoch end
  // ==========================================================================

  typedef enum logic [2:0] {
    DIST_IDLE     = 3'd0,
    DIST_PRODUCT  = 3'd1,
    DIST_SUBTRACT = 3'd2,
    DIST_LOW      = 3'd3,
    DIST_HIGH     = 3'd4,
    DIST_DONE     = 3'd5
  } distance_state_e;

  distance_state_e                           distance_state_q;
  logic            [           PERIOD_W-1:0] periods_left_q;
  logic            [         DISTANCE_W-1:0] multiplicand_q;
  logic            [         DISTANCE_W-1:0] product_q;
  logic            [         DISTANCE_W-1:0] addend_q;
  logic            [                    3:0] product_step_q;
  logic                                      product_carry_q;
  logic            [        REMAINDER_W-1:0] remainder_q;
  logic            [        REMAINDER_W-1:0] divisor_q;
  logic            [            REM_LOW_W:0] low_difference_q;
  logic            [         QUOTIENT_W-1:0] quotient_q;
  logic            [                    3:0] bit_q;
  logic            [REMAINDER_W-REM_LOW_W:0] high_difference;
  logic            [REMAINDER_W-REM_LOW_W:0] high_difference_q;
  logic            [REMAINDER_W-REM_LOW_W:0] high_borrowed_q;

  // Both upper differences are formed with the lower one, and its borrow
  // picks one in the next cycle
  assign high_difference = low_difference_q[REM_LOW_W] ? high_borrowed_q : high_difference_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      distance_state_q <= DIST_IDLE;
    end else if (start) begin
      distance_state_q <= DIST_PRODUCT;
    end else begin
      case (distance_state_q)
        DIST_PRODUCT: begin
          if (product_step_q == 4'(PERIOD_W)) begin
            distance_state_q <= DIST_SUBTRACT;
          end
        end
        DIST_SUBTRACT: begin
          // The distance less one is the whole part of the remainder. Past
          // 2,048 chips no end can fall within 2,048 samples.
          if ((product_q - addend_q) > DISTANCE_W'(2048)) begin
            distance_state_q <= DIST_DONE;
          end else begin
            distance_state_q <= DIST_LOW;
          end
        end
        DIST_LOW: distance_state_q <= DIST_HIGH;
        DIST_HIGH: begin
          if (bit_q == '0 || (bit_q == 4'd11 && !high_difference[REMAINDER_W-REM_LOW_W])) begin
            distance_state_q <= DIST_DONE;
          end else begin
            distance_state_q <= DIST_LOW;
          end
        end
        default:  ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (distance_state_q)
      DIST_PRODUCT: begin
        // Shift and add in carry-split halves. The step after the last bit
        // of M - p adds nothing and takes in the last carry.
        {product_carry_q, product_q[PRODUCT_LOW_W-1:0]} <=
            {1'b0, product_q[PRODUCT_LOW_W-1:0]} +
            {1'b0, (periods_left_q[0] ? multiplicand_q[PRODUCT_LOW_W-1:0] : '0)};
        product_q[DISTANCE_W-1:PRODUCT_LOW_W] <= product_q[DISTANCE_W-1:PRODUCT_LOW_W] +
            (periods_left_q[0] ? multiplicand_q[DISTANCE_W-1:PRODUCT_LOW_W] : '0) +
            (DISTANCE_W - PRODUCT_LOW_W)'(product_carry_q);
        periods_left_q <= periods_left_q >> 1;
        multiplicand_q <= multiplicand_q << 1;
        product_step_q <= product_step_q + 1'b1;
      end
      DIST_SUBTRACT: begin
        remainder_q <= {11'(product_q - addend_q - 1'b1), ~start_fraction[CHIP_FRAC_W-1:0]};
        divisor_q   <= REMAINDER_W'(start_rate) << 11;
        bit_q       <= 4'd11;
        quotient_q  <= ((product_q - addend_q) > DISTANCE_W'(2048)) ? NO_BOUNDARY : '0;
      end
      DIST_LOW: begin
        low_difference_q <= {1'b0, remainder_q[REM_LOW_W-1:0]} - {1'b0, divisor_q[REM_LOW_W-1:0]};
        high_difference_q <= {1'b0, remainder_q[REMAINDER_W-1:REM_LOW_W]} -
            {1'b0, divisor_q[REMAINDER_W-1:REM_LOW_W]};
        high_borrowed_q <= {1'b0, remainder_q[REMAINDER_W-1:REM_LOW_W]} -
            {1'b0, divisor_q[REMAINDER_W-1:REM_LOW_W]} - 1'b1;
      end
      DIST_HIGH: begin
        if (!high_difference[REMAINDER_W-REM_LOW_W]) begin
          remainder_q <= {
            high_difference[REMAINDER_W-REM_LOW_W-1:0], low_difference_q[REM_LOW_W-1:0]
          };
          quotient_q[bit_q] <= 1'b1;
          if (bit_q == 4'd11) begin
            quotient_q <= NO_BOUNDARY;
          end
        end
        divisor_q <= divisor_q >> 1;
        bit_q     <= bit_q - 1'b1;
      end
      default: ;
    endcase
    if (start) begin
      periods_left_q  <= end_period - start_period;
      multiplicand_q  <= DISTANCE_W'(length);
      product_q       <= '0;
      product_carry_q <= 1'b0;
      product_step_q  <= '0;
      addend_q        <= DISTANCE_W'(start_chip) + DISTANCE_W'(start_fraction[CHIP_FRAC_W]);
    end
  end

  // The sample count to the boundary is the quotient plus one
  always_comb begin
    if (quotient_q == NO_BOUNDARY) begin
      boundary_samples = NO_BOUNDARY;
    end else begin
      boundary_samples = quotient_q + 1'b1;
    end
  end

  // ==========================================================================
  // Window tails
  // ==========================================================================

  // (chip - 16) mod L by repeated addition of L, which also counts the
  // primary wraps crossed on the way back.
  logic signed [CODE_LENGTH_W+1:0] tail_q;
  logic signed [CODE_LENGTH_W+1:0] slew_tail_q;
  logic        [              2:0] tail_wraps_q;
  logic        [              2:0] slew_wraps_q;
  logic        [     PERIOD_W-1:0] periods_to_end_q;
  logic                            tails_done;

  assign tails_done = !tail_q[CODE_LENGTH_W+1] && !slew_tail_q[CODE_LENGTH_W+1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_q      <= '0;
      slew_tail_q <= '0;
    end else if (start) begin
      tail_q <= (CODE_LENGTH_W + 2)'(chip) - (CODE_LENGTH_W + 2)'(REPLICA_BACK_CHIPS);
      slew_tail_q <= (CODE_LENGTH_W + 2)'(slew_chip) - (CODE_LENGTH_W + 2)'(REPLICA_BACK_CHIPS);
      tail_wraps_q <= '0;
      slew_wraps_q <= '0;
      periods_to_end_q <= slew_at_start ? '0 : end_period - period;
    end else begin
      if (tail_q[CODE_LENGTH_W+1]) begin
        tail_q       <= tail_q + (CODE_LENGTH_W + 2)'(length);
        tail_wraps_q <= tail_wraps_q + 1'b1;
      end
      if (slew_tail_q[CODE_LENGTH_W+1]) begin
        slew_tail_q  <= slew_tail_q + (CODE_LENGTH_W + 2)'(length);
        slew_wraps_q <= slew_wraps_q + 1'b1;
      end
    end
  end

  assign tail_chip      = tail_q[CODE_LENGTH_W-1:0];
  assign slew_tail_chip = slew_tail_q[CODE_LENGTH_W-1:0];

  // ==========================================================================
  // Secondary indices of the slewed window
  // ==========================================================================

  // The context chip sits w_t wraps before the prompt, which is P wraps
  // before the slew at the epoch end (none for a slew at the start sample).
  // The slew moves the index by q, and the slewed window starts w_s wraps
  // back, so its first chip has (k + w_t + P + q - w_s) mod Ls. Adding
  // 8 Ls keeps the sum positive, and the modulo is a restoring reduction
  // one bit a cycle.
  localparam int MOVED_W = 11;  // 127 + 127 + 510 + 6 + 8 x 128 < 2^11
  localparam int SHIFTED_W = MOVED_W + 7;
  localparam logic [3:0] REDUCE_STEPS = 4'(MOVED_W);

  logic [1:0][    MOVED_W-1:0] moved_base_q;
  logic [1:0][    MOVED_W-1:0] moved_q;
  logic [1:0][  SHIFTED_W-1:0] shifted_length_q;
  logic [1:0][SECONDARY_W-1:0] component_secondary;
  logic [1:0][SECONDARY_W-1:0] component_move;
  logic [1:0][            7:0] component_length;
  logic                        reduce_started_q;
  logic [3:0]                  reduce_step_q;
  logic                        reduce_done;

  assign component_secondary = {data_secondary, pilot_secondary};
  assign component_move      = {slew_data_move, slew_pilot_move};
  assign component_length    = {data_secondary_length, pilot_secondary_length};
  assign reduce_done         = reduce_started_q && (reduce_step_q == REDUCE_STEPS);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      reduce_started_q <= 1'b0;
      reduce_step_q    <= '0;
    end else if (!reduce_started_q) begin
      reduce_started_q <= tails_done;
    end else if (!reduce_done) begin
      reduce_step_q <= reduce_step_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int component = 0; component < 2; component++) begin
      if (start) begin
        moved_base_q[component] <= MOVED_W'(component_secondary[component]) +
            MOVED_W'(component_move[component]) + {component_length[component], 3'b000};
      end else if (!reduce_started_q) begin
        moved_q[component] <= moved_base_q[component] + MOVED_W'(periods_to_end_q) +
            MOVED_W'(tail_wraps_q) - MOVED_W'(slew_wraps_q);
        shifted_length_q[component] <= SHIFTED_W'(component_length[component]) << (MOVED_W - 1);
      end else if (!reduce_done) begin
        if (SHIFTED_W'(moved_q[component]) >= shifted_length_q[component]) begin
          moved_q[component] <= moved_q[component] - MOVED_W'(shifted_length_q[component]);
        end
        shifted_length_q[component] <= shifted_length_q[component] >> 1;
      end
    end
  end

  assign slew_pilot_tail = SECONDARY_W'(moved_q[0]);
  assign slew_data_tail  = SECONDARY_W'(moved_q[1]);

  // Registered, so the replica load that it starts leaves a flop
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      done <= 1'b0;
    end else begin
      done <= mult_done && (distance_state_q == DIST_DONE) && reduce_done;
    end
  end

endmodule
