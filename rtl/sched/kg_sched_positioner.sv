// ============================================================================
// kg_sched_positioner.sv : code position after a slew or start
// ============================================================================

module kg_sched_positioner
  import kg_pkg::*;
#(
    parameter int POSITION_W = 24
) (
    input logic clk,
    input logic rst_n,

    input  logic                                                 job_valid,
    output logic                                                 job_ready,
    input  logic                                                 job_slew,
    input  logic signed [   POSITION_W-1:0]                      job_position,
    input  logic                                                 job_fraction,
    input  logic        [CODE_LENGTH_W-1:0]                      job_length,
    input  logic        [              7:0]                      job_periods,
    input  logic        [     PERIOD_W-1:0]                      job_period,
    input  logic        [              9:0]                      job_min_chips,
    input  logic        [  SECONDARY_W-1:0]                      job_secondary,
    input  logic        [              1:0][                7:0] job_secondary_length,
    input  logic        [              3:0][LFSR_STAGES_MAX-1:0] job_feedback,
    input  logic        [              3:0][LFSR_STAGES_MAX-1:0] job_init,

    output logic                                 result_valid,
    output logic             [CODE_LENGTH_W-1:0] result_chip,
    output logic             [     PERIOD_W-1:0] result_period,
    output logic                                 result_lengthened,
    output component_state_t                     result_pilot,
    output component_state_t                     result_data
);

  localparam int DIV_W = POSITION_W + 2;
  localparam int MAG_W = DIV_W - 1;
  localparam int DIVISOR_W = CODE_LENGTH_W;
  localparam int STEP_W = $clog2(MAG_W + 1);
  localparam int PRODUCT_W = CODE_LENGTH_W + 8;
  localparam int LFSR_W = LFSR_STAGES_MAX;
  localparam int BACK = REPLICA_BACK_CHIPS;

  typedef logic [LFSR_W-1:0][LFSR_W-1:0] matrix_t;

  typedef enum logic [2:0] {
    OP_CHIP,    // s by L: q and r
    OP_BACK,    // s - BACK by L: chip of the context registers
    OP_PERIOD,  // q plus the base period by M
    OP_PILOT,   // secondary move, pilot
    OP_DATA     // secondary move, data
  } operation_e;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_DIVIDE,
    ST_FIX,
    ST_SETTLE,
    ST_MULTIPLY,
    ST_LFSR,
    ST_DONE
  } state_e;

  state_e                                    state_q;
  operation_e                                operation_q;

  // ==========================================================================
  // Job registers
  // ==========================================================================

  logic                                      slew_q;
  logic signed [ POSITION_W-1:0]             position_q;
  logic                                      fraction_q;
  logic        [  DIVISOR_W-1:0]             length_q;
  logic        [            7:0]             periods_q;
  logic        [            9:0]             min_chips_q;
  logic        [SECONDARY_W-1:0]             secondary_q;
  logic        [            1:0][       7:0] secondary_length_q;
  logic        [            3:0][LFSR_W-1:0] feedback_q;
  logic        [            3:0][LFSR_W-1:0] init_q;

  logic signed [      DIV_W-1:0]             chip_quotient_q;
  logic        [  DIVISOR_W-1:0]             chip_q;
  logic signed [      DIV_W-1:0]             back_quotient_q;
  logic        [  DIVISOR_W-1:0]             back_chip_q;
  logic        [   PERIOD_W-1:0]             period_q;
  logic        [   PERIOD_W-1:0]             base_period_q;
  logic        [SECONDARY_W-1:0]             pilot_secondary_q;
  logic        [SECONDARY_W-1:0]             data_secondary_q;

  assign job_ready = rst_n && (state_q == ST_IDLE);

  // ==========================================================================
  // Divider
  // ==========================================================================

  // Restoring division of the magnitude, one quotient bit a cycle, then a
  // fix-up step that rounds the quotient toward minus infinity. A negative
  // dividend is loaded inverted, as -s - 1, to keep a negate off the load.
  // With q and r of -s - 1, the floor is -(q + 1) remainder L - 1 - r.
  logic signed [    DIV_W-1:0] dividend;
  logic        [DIVISOR_W-1:0] divisor;
  logic        [DIVISOR_W-1:0] divisor_q;
  logic signed [    DIV_W-1:0] move;
  logic signed [    DIV_W-1:0] move_q;
  logic signed [    DIV_W-1:0] back_position_q;
  logic signed [    DIV_W-1:0] period_dividend_q;
  logic        [    MAG_W-1:0] magnitude_q;
  logic        [DIVISOR_W-1:0] remainder_q;
  logic        [    MAG_W-1:0] quotient_q;
  logic                        negative_q;
  logic        [   STEP_W-1:0] step_q;
  logic        [  DIVISOR_W:0] remainder_shifted;
  logic                        remainder_fits;
  logic signed [    DIV_W-1:0] quotient_floor;
  logic        [DIVISOR_W-1:0] remainder_floor;

  // A slew moves the secondary indices by q. A start places them at the
  // index of the context chip, k + floor((j - BACK) / L).
  assign move = slew_q ? chip_quotient_q : DIV_W'(secondary_q) + back_quotient_q;

  always_comb begin
    dividend = '0;
    divisor  = length_q;
    case (operation_q)
      OP_CHIP: dividend = DIV_W'(position_q);
      OP_BACK: dividend = back_position_q;
      OP_PERIOD: begin
        dividend = period_dividend_q;
        divisor  = DIVISOR_W'(periods_q);
      end
      OP_PILOT: begin
        dividend = move_q;
        divisor  = DIVISOR_W'(secondary_length_q[0]);
      end
      default: begin
        dividend = move_q;
        divisor  = DIVISOR_W'(secondary_length_q[1]);
      end
    endcase
  end

  assign remainder_shifted = {remainder_q, magnitude_q[MAG_W-1]};
  // The divisor is registered with the magnitude, to keep the operation
  // select off the subtractor
  assign remainder_fits    = remainder_shifted >= {1'b0, divisor_q};

  always_comb begin
    if (negative_q) begin
      quotient_floor  = ~DIV_W'(quotient_q);
      remainder_floor = divisor_q + ~remainder_q;
    end else begin
      quotient_floor  = DIV_W'(quotient_q);
      remainder_floor = remainder_q;
    end
  end

  // ==========================================================================
  // Epoch length
  // ==========================================================================

  // Chips left in the epoch after the new position: L (M - p) - r, by
  // shift and add over the eight bits of M - p.
  logic        [          7:0] periods_left_q;
  logic        [PRODUCT_W-1:0] addend_q;
  logic        [PRODUCT_W-1:0] product_q;
  logic        [          2:0] multiply_step_q;
  logic signed [  PRODUCT_W:0] chips_left;

  assign chips_left = $signed({1'b0, product_q}) - $signed((PRODUCT_W + 1)'(chip_q));

  // ==========================================================================
  // LFSR jump
  // ==========================================================================

  // The register state at chip n is A^n applied to the initial state. The
  // powers A^(2^i) are built by squaring, one bit of n a cycle.
  matrix_t                                         power_q;
  logic    [               LFSR_W-1:0]             lfsr_state_q;
  logic    [                      1:0]             lfsr_index_q;
  logic    [       $clog2(LFSR_W)-1:0]             lfsr_bit_q;
  logic    [                      3:0][LFSR_W-1:0] lfsr_result_q;
  matrix_t                                         power_squared;
  logic    [(1 << $clog2(LFSR_W))-1:0]             back_chip_bits;

  assign back_chip_bits = (1 << $clog2(LFSR_W))'(back_chip_q);
  logic [LFSR_W-1:0] power_applied;

  function automatic matrix_t step_matrix(input logic [LFSR_W-1:0] feedback);
    matrix_t matrix;
    matrix[0] = feedback;
    for (int row = 1; row < LFSR_W; row++) begin
      matrix[row] = LFSR_W'(1) << (row - 1);
    end
    return matrix;
  endfunction

  always_comb begin
    for (int row = 0; row < LFSR_W; row++) begin
      power_squared[row] = '0;
      for (int column = 0; column < LFSR_W; column++) begin
        if (power_q[row][column]) begin
          power_squared[row] = power_squared[row] ^ power_q[column];
        end
      end
      power_applied[row] = ^(power_q[row] & lfsr_state_q);
    end
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= ST_IDLE;
      operation_q <= OP_CHIP;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (job_valid) begin
            state_q     <= ST_DIVIDE;
            operation_q <= OP_CHIP;
          end
        end

        ST_DIVIDE: begin
          if (step_q == STEP_W'(MAG_W)) begin
            state_q <= ST_FIX;
          end
        end

        ST_FIX: begin
          state_q <= ST_SETTLE;
          case (operation_q)
            OP_CHIP:   operation_q <= OP_BACK;
            OP_BACK:   operation_q <= slew_q ? OP_PERIOD : OP_PILOT;
            OP_PERIOD: operation_q <= OP_PILOT;
            OP_PILOT:  operation_q <= OP_DATA;
            default:   state_q <= ST_MULTIPLY;
          endcase
        end

        ST_SETTLE: state_q <= ST_DIVIDE;

        ST_MULTIPLY: begin
          if (multiply_step_q == 3'd7) begin
            state_q <= ST_LFSR;
          end
        end

        ST_LFSR: begin
          if (lfsr_index_q == 2'd3 && lfsr_bit_q == $clog2(LFSR_W)'(LFSR_W - 1)) begin
            state_q <= ST_DONE;
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign result_valid = (state_q == ST_DONE);

  // The sums that feed the divider are registered, so that a step holds a
  // single carry chain. The settle state after each fix-up gives them a cycle.
  always_ff @(posedge clk) begin
    move_q            <= move;
    back_position_q   <= DIV_W'(position_q) - DIV_W'(BACK);
    period_dividend_q <= chip_quotient_q + DIV_W'(base_period_q);
  end

  // Job capture and division steps
  always_ff @(posedge clk) begin
    if (state_q == ST_IDLE && job_valid) begin
      slew_q             <= job_slew;
      position_q         <= job_position;
      fraction_q         <= job_fraction;
      length_q           <= job_length;
      periods_q          <= job_periods;
      min_chips_q        <= job_min_chips;
      secondary_q        <= job_slew ? '0 : job_secondary;
      secondary_length_q <= job_secondary_length;
      feedback_q         <= job_feedback;
      init_q             <= job_init;
      period_q           <= job_period;
      base_period_q      <= job_period;
      step_q             <= '0;
    end

    if ((state_q == ST_IDLE && job_valid) || state_q == ST_FIX) begin
      step_q <= '0;
    end else if (state_q == ST_DIVIDE) begin
      if (step_q == '0) begin
        negative_q  <= dividend[DIV_W-1];
        divisor_q   <= divisor;
        magnitude_q <= dividend[DIV_W-1] ? MAG_W'(~dividend) : MAG_W'(dividend);
        remainder_q <= '0;
        quotient_q  <= '0;
      end else begin
        magnitude_q <= {magnitude_q[MAG_W-2:0], 1'b0};
        quotient_q <= {quotient_q[MAG_W-2:0], remainder_fits};
        remainder_q <= remainder_fits ? DIVISOR_W'(remainder_shifted - {1'b0, divisor_q})
                                      : remainder_shifted[DIVISOR_W-1:0];
      end
      step_q <= step_q + 1'b1;
    end

    if (state_q == ST_FIX) begin
      case (operation_q)
        OP_CHIP: begin
          chip_quotient_q <= quotient_floor;
          chip_q          <= remainder_floor;
        end
        OP_BACK: begin
          back_quotient_q <= quotient_floor;
          back_chip_q     <= remainder_floor;
        end
        OP_PERIOD: period_q <= PERIOD_W'(remainder_floor);
        OP_PILOT:  pilot_secondary_q <= SECONDARY_W'(remainder_floor);
        default:   data_secondary_q <= SECONDARY_W'(remainder_floor);
      endcase
    end
  end

  // Multiply and LFSR steps
  always_ff @(posedge clk) begin
    if (state_q == ST_FIX) begin
      periods_left_q  <= periods_q - 8'(period_q);
      addend_q        <= PRODUCT_W'(length_q);
      product_q       <= '0;
      multiply_step_q <= '0;
    end else if (state_q == ST_MULTIPLY) begin
      // The multiplier bits and the shifted length step along in registers,
      // to keep a barrel shift off the adder
      if (periods_left_q[0]) begin
        product_q <= product_q + addend_q;
      end
      periods_left_q  <= periods_left_q >> 1;
      addend_q        <= addend_q << 1;
      multiply_step_q <= multiply_step_q + 1'b1;
    end

    if (state_q == ST_MULTIPLY) begin
      lfsr_index_q <= '0;
      lfsr_bit_q   <= '0;
      power_q      <= step_matrix(feedback_q[0]);
      lfsr_state_q <= init_q[0];
    end else if (state_q == ST_LFSR) begin
      if (lfsr_bit_q == $clog2(LFSR_W)'(LFSR_W - 1)) begin
        lfsr_result_q[lfsr_index_q] <= back_chip_bits[lfsr_bit_q] ? power_applied : lfsr_state_q;
        lfsr_index_q                <= lfsr_index_q + 1'b1;
        lfsr_bit_q                  <= '0;
        power_q                     <= step_matrix(feedback_q[lfsr_index_q+1'b1]);
        lfsr_state_q                <= init_q[lfsr_index_q+1'b1];
      end else begin
        if (back_chip_bits[lfsr_bit_q]) begin
          lfsr_state_q <= power_applied;
        end
        power_q    <= power_squared;
        lfsr_bit_q <= lfsr_bit_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Result
  // ==========================================================================

  logic                      lengthened;
  logic signed [PRODUCT_W:0] min_left;

  // A nonzero fraction can carry a chip, so an epoch of exactly the minimum
  // is lengthened too when the position has one.
  assign min_left = $signed((PRODUCT_W + 1)'(min_chips_q));
  assign lengthened = (chips_left < min_left) || (chips_left == min_left && fraction_q);

  assign result_chip = chip_q;
  assign result_period = period_q;
  assign result_lengthened = lengthened;
  assign result_pilot = '{
          lfsr1: lfsr_result_q[0],
          lfsr2: lfsr_result_q[1],
          secondary: pilot_secondary_q
      };
  assign result_data = '{
          lfsr1: lfsr_result_q[2],
          lfsr2: lfsr_result_q[3],
          secondary: data_secondary_q
      };

endmodule
