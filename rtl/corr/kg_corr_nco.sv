// ============================================================================
// kg_corr_nco.sv : code and carrier phases of each pass and lane
// ============================================================================

module kg_corr_nco
  import kg_pkg::*;
  import kg_corr_pkg::*;
#(
    parameter int NUM_LANES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                              pass_valid,
    input pass_t                             pass,
    input mult_t [SLOTS-1:0][1:0][MULTS-1:0] code_mult,
    input mult_t [SLOTS-1:0][1:0][MULTS-1:0] carrier_mult,

    input phase_t [SLOTS-1:0]                    load_phase,
    input slew_t  [SLOTS-1:0]                    slew,
    input logic   [SLOTS-1:0][CODE_LENGTH_W-1:0] length,
    input logic   [SLOTS-1:0][              7:0] pilot_secondary_length,
    input logic   [SLOTS-1:0][              7:0] data_secondary_length,

    // Lanes toward the wipe-off (after stage C)
    output logic                       wipe_valid,
    output pass_t                      wipe_pass,
    output logic  [NUM_LANES-1:0]      wipe_enable,
    output logic  [NUM_LANES-1:0][5:0] wipe_carrier_index,

    // Base state of each pass (after stage D)
    output logic   state_valid,
    output pass_t  state_pass,
    output phase_t state_phase,

    // Lanes toward the replica lookup (after stage E)
    output logic                                      lookup_valid,
    output pass_t                                     lookup_pass,
    output logic  [ADVANCE_W-1:0]                     lookup_advance,
    output logic  [NUM_LANES-1:0]                     lookup_enable,
    output logic  [NUM_LANES-1:0][WINDOW_INDEX_W-1:0] lookup_index,
    output logic  [NUM_LANES-1:0][               7:0] lookup_fraction,
    output logic  [NUM_LANES-1:0][  SUBCARRIER_W-1:0] lookup_subcarrier
);

  localparam int HALF = 16;
  localparam int CHIP_STEP_W = CODE_LENGTH_W + 2;  // signed, chip less two code lengths

  typedef logic [HALF-1:0] half_t;

  function automatic logic [NUM_LANES-1:0] lane_mask(input op_e op,
                                                     input logic [LANE_FIELD_W-1:0] first_lane,
                                                     input logic [LANE_FIELD_W-1:0] end_lane);
    logic [NUM_LANES-1:0] mask;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      mask[lane] = (op == OP_LANES) && (LANE_FIELD_W'(lane) >= first_lane) &&
          (LANE_FIELD_W'(lane) < end_lane);
    end
    return mask;
  endfunction

  function automatic logic [SECONDARY_W-1:0] secondary_add(input logic [SECONDARY_W-1:0] index,
                                                           input logic [SECONDARY_W-1:0] move,
                                                           input logic [7:0] secondary_length);
    logic [7:0] sum;
    sum = 8'(index) + 8'(move);
    return (sum >= secondary_length) ? SECONDARY_W'(sum - secondary_length) : SECONDARY_W'(sum);
  endfunction

  // Two wraps in one pass happen only with a three-chip code, and then a
  // secondary length of one needs the second reduction. The index plus one
  // and plus two is compared with one and two lengths side by side, so the
  // second reduction does not wait for the first. The top index is handled
  // apart because one step past it wraps to zero in seven bits.
  function automatic logic [SECONDARY_W-1:0] secondary_wrap(input logic [SECONDARY_W-1:0] index,
                                                            input logic [1:0] wraps,
                                                            input logic [7:0] secondary_length);
    logic [            7:0] index_wide;
    logic [            7:0] one_on;
    logic [            7:0] two_on;
    logic [            8:0] two_lengths;
    logic                   once_wraps;
    logic                   twice_after_wrap;
    logic                   twice_plain;
    logic [SECONDARY_W-1:0] twice;
    index_wide       = 8'(index);
    one_on           = index_wide + 8'd1;
    two_on           = index_wide + 8'd2;
    two_lengths      = {secondary_length, 1'b0};
    once_wraps       = one_on >= secondary_length;
    twice_after_wrap = 9'(two_on) >= two_lengths;
    twice_plain      = (index != '1) && (two_on >= secondary_length);

    if (once_wraps) begin
      twice = twice_after_wrap ? SECONDARY_W'(two_on - two_lengths[7:0]) :
          SECONDARY_W'(two_on - secondary_length);
    end else begin
      twice = twice_plain ? SECONDARY_W'(two_on - secondary_length) : SECONDARY_W'(two_on);
    end

    case (wraps)
      2'd0: return secondary_add(index, '0, secondary_length);
      2'd2: return twice;
      default: return secondary_add(index, SECONDARY_W'(1), secondary_length);
    endcase
  endfunction

  // ==========================================================================
  // Stage A: lower halves and lane offsets
  // ==========================================================================

  // The lane multiples of the job are copied at its load pass, which keeps
  // the slot select off the path into the phase adders.
  mult_t [      1:0][MULTS-1:0] job_code_mult_q;
  mult_t [      1:0][MULTS-1:0] job_carrier_mult_q;
  mult_t [MULTS-1:0]            job_code_mult;
  mult_t [MULTS-1:0]            job_carrier_mult;

  always_ff @(posedge clk) begin
    if (pass_valid && (pass.op == OP_LOAD)) begin
      job_code_mult_q    <= code_mult[pass.slot];
      job_carrier_mult_q <= carrier_mult[pass.slot];
    end
  end

  assign job_code_mult    = job_code_mult_q[pass.rate_new];
  assign job_carrier_mult = job_carrier_mult_q[pass.rate_new];

  logic  [LANE_FIELD_W-1:0] span;
  mult_t                    code_step;
  mult_t                    carrier_step;
  half_t                    code_low_q;
  half_t                    theta_low_q;

  assign span = pass.end_lane - pass.first_lane;

  always_comb begin
    code_step    = '0;
    carrier_step = '0;
    if (pass.op == OP_LANES) begin
      for (int lanes = 0; lanes < MULTS; lanes++) begin
        if (span == LANE_FIELD_W'(lanes)) begin
          code_step    = job_code_mult[lanes];
          carrier_step = job_carrier_mult[lanes];
        end
      end
    end
  end

  // A slewed pass moves the code by s_f before its lanes. The fraction is
  // added to the step here and to each lane offset in stage B, so the
  // running phase takes no extra add. It lies wholly in the upper half.
  logic [MULT_W-HALF-1:0] slew_step;

  assign slew_step = pass.slew ? (MULT_W - HALF)'({slew[pass.slot].fraction, 8'd0}) : '0;

  logic                    a_valid_q;
  pass_t                   a_pass_q;
  half_t                   a_code_low_q;
  logic                    a_code_carry_q;
  logic  [MULT_W-HALF-1:0] a_code_step_q;
  half_t                   a_theta_low_q;
  logic                    a_theta_carry_q;
  logic  [MULT_W-HALF-1:0] a_carrier_step_q;
  mult_t [  NUM_LANES-1:0] a_code_offset_q;
  mult_t [  NUM_LANES-1:0] a_carrier_offset_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= pass_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_valid) begin
      a_pass_q                       <= pass;
      a_code_low_q                   <= code_low_q;
      a_theta_low_q                  <= theta_low_q;
      a_code_step_q                  <= code_step[MULT_W-1:HALF] + slew_step;
      a_carrier_step_q               <= carrier_step[MULT_W-1:HALF];
      {a_code_carry_q, code_low_q}   <= {1'b0, code_low_q} + {1'b0, code_step[HALF-1:0]};
      {a_theta_carry_q, theta_low_q} <= {1'b0, theta_low_q} + {1'b0, carrier_step[HALF-1:0]};
      if (pass.op == OP_LOAD) begin
        code_low_q      <= load_phase[pass.slot].fraction[HALF-1:0];
        theta_low_q     <= load_phase[pass.slot].carrier_phase[HALF-1:0];
        a_code_carry_q  <= 1'b0;
        a_theta_carry_q <= 1'b0;
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        a_code_offset_q[lane]    <= '0;
        a_carrier_offset_q[lane] <= '0;
        for (int step = 0; step <= lane; step++) begin
          if (LANE_FIELD_W'(lane - step) == pass.first_lane) begin
            a_code_offset_q[lane]    <= job_code_mult[step];
            a_carrier_offset_q[lane] <= job_carrier_mult[step];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Stage B: upper halves, pass advance and lane lower halves
  // ==========================================================================

  half_t                                            code_high_q;
  half_t                                            theta_high_q;

  logic                                             b_valid_q;
  pass_t                                            b_pass_q;
  logic        [  CHIP_FRAC_W-1:0]                  b_code_q;
  logic        [             31:0]                  b_theta_q;
  logic        [    ADVANCE_W-1:0]                  b_advance_q;
  logic signed [              3:0]                  b_cycles_step_q;
  logic        [    NUM_LANES-1:0][         HALF:0] b_code_lane_low_q;
  logic        [    NUM_LANES-1:0][         HALF:0] b_theta_lane_low_q;
  logic        [    NUM_LANES-1:0][MULT_W-HALF-1:0] b_code_offset_q;
  logic        [    NUM_LANES-1:0][       HALF-1:0] b_carrier_offset_q;
  logic        [  CHIP_STEP_W-1:0]                  b_once_q;
  logic        [  CHIP_STEP_W-1:0]                  b_twice_q;
  logic        [CODE_LENGTH_W-1:0]                  b_slew_chip_q;
  logic        [     PERIOD_W-1:0]                  b_slew_period_q;
  logic        [  SECONDARY_W-1:0]                  b_slew_pilot_q;
  logic        [  SECONDARY_W-1:0]                  b_slew_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid_q) begin
      logic [         HALF:0] code_sum;
      logic [         HALF:0] theta_sum;
      logic [  ADVANCE_W-1:0] advance_upper;
      logic [  ADVANCE_W-1:0] advance_carried;
      logic [CHIP_STEP_W-1:0] length_once;
      logic [CHIP_STEP_W-1:0] length_twice;
      logic [CHIP_STEP_W-1:0] once_upper;
      logic [CHIP_STEP_W-1:0] once_carried;
      logic [CHIP_STEP_W-1:0] twice_upper;
      logic [CHIP_STEP_W-1:0] twice_carried;
      code_sum  = {1'b0, code_high_q} + {1'b0, a_code_step_q[HALF-1:0]} + (HALF + 1)'(a_code_carry_q);
      theta_sum = {1'b0, theta_high_q} + {1'b0, a_carrier_step_q[HALF-1:0]} +
          (HALF + 1)'(a_theta_carry_q);
      advance_upper = ADVANCE_W'(a_code_step_q[MULT_W-HALF-1:HALF]);
      advance_carried = advance_upper + ADVANCE_W'(1);
      length_once = CHIP_STEP_W'(length[a_pass_q.slot]);
      length_twice = CHIP_STEP_W'(length[a_pass_q.slot]) << 1;
      once_upper = CHIP_STEP_W'(advance_upper) - length_once;
      once_carried = CHIP_STEP_W'(advance_carried) - length_once;
      twice_upper = CHIP_STEP_W'(advance_upper) - length_twice;
      twice_carried = CHIP_STEP_W'(advance_carried) - length_twice;

      b_pass_q        <= a_pass_q;
      b_once_q        <= code_sum[HALF] ? once_carried : once_upper;
      b_twice_q       <= code_sum[HALF] ? twice_carried : twice_upper;
      b_slew_chip_q   <= slew[a_pass_q.slot].chip;
      b_slew_period_q <= slew[a_pass_q.slot].period;
      b_slew_pilot_q  <= slew[a_pass_q.slot].pilot_secondary;
      b_slew_data_q   <= slew[a_pass_q.slot].data_secondary;
      b_code_q        <= {code_high_q, a_code_low_q};
      b_theta_q       <= {theta_high_q, a_theta_low_q};
      b_advance_q     <= ADVANCE_W'(a_code_step_q[MULT_W-HALF-1:HALF]) + ADVANCE_W'(code_sum[HALF]);
      b_cycles_step_q <= signed'(a_carrier_step_q[MULT_W-HALF-1:HALF]) + 4'(theta_sum[HALF]);
      code_high_q     <= code_sum[HALF-1:0];
      theta_high_q    <= theta_sum[HALF-1:0];
      if (a_pass_q.op == OP_LOAD) begin
        code_high_q     <= load_phase[a_pass_q.slot].fraction[31:HALF];
        theta_high_q    <= load_phase[a_pass_q.slot].carrier_phase[31:HALF];
        b_advance_q     <= '0;
        b_once_q        <= -length_once;
        b_twice_q       <= -length_twice;
        b_cycles_step_q <= '0;
      end

      for (int lane = 0; lane < NUM_LANES; lane++) begin
        b_code_lane_low_q[lane] <= {1'b0, a_code_low_q} + {1'b0, a_code_offset_q[lane][HALF-1:0]};
        b_theta_lane_low_q[lane] <= {1'b0, a_theta_low_q} + {1'b0, a_carrier_offset_q[lane][HALF-1:0]};
        b_code_offset_q[lane] <= a_code_offset_q[lane][MULT_W-1:HALF] + (a_pass_q.slew ?
            (MULT_W - HALF)'({slew[a_pass_q.slot].fraction, 8'd0}) : '0);
        b_carrier_offset_q[lane] <= a_carrier_offset_q[lane][2*HALF-1:HALF];
      end
    end
  end

  // ==========================================================================
  // Stage C: lane phases, chip counters and the lower cycle half
  // ==========================================================================

  logic  [CODE_LENGTH_W-1:0]                  chip_q;
  logic  [     PERIOD_W-1:0]                  period_q;
  half_t                                      cycles_low_q;

  logic                                       c_valid_q;
  pass_t                                      c_pass_q;
  logic  [    NUM_LANES-1:0]                  c_enable_q;
  logic  [  CHIP_FRAC_W-1:0]                  c_code_q;
  logic  [             31:0]                  c_theta_q;
  logic  [    ADVANCE_W-1:0]                  c_advance_q;
  logic  [CODE_LENGTH_W-1:0]                  c_chip_q;
  logic  [     PERIOD_W-1:0]                  c_period_q;
  logic  [              1:0]                  c_wraps_q;
  half_t                                      c_cycles_low_q;
  logic                                       c_cycles_carry_q;
  logic                                       c_cycles_negative_q;
  logic  [    NUM_LANES-1:0][CHIP_FRAC_W-1:0] c_lane_fraction_q;
  logic  [    NUM_LANES-1:0][  ADVANCE_W-1:0] c_lane_advance_q;
  logic  [    NUM_LANES-1:0][            5:0] c_carrier_index_q;
  logic  [              7:0]                  c_pilot_length_q;
  logic  [              7:0]                  c_data_length_q;
  logic  [  SECONDARY_W-1:0]                  c_slew_pilot_q;
  logic  [  SECONDARY_W-1:0]                  c_slew_data_q;

  typedef struct packed {
    logic [CODE_LENGTH_W-1:0] chip;
    logic [1:0]               wraps;
  } chip_step_t;

  // The sum and the sum less one and two code lengths are formed side by
  // side, and the signs of the differences give the wraps, so no compare
  // waits for an add. Stage B has already taken the lengths off the
  // advance, for both carries of the lower half, so each sum here is a
  // plain two-input add.
  function automatic chip_step_t chip_step(
      input logic [CODE_LENGTH_W-1:0] base, input logic [ADVANCE_W-1:0] advance,
      input logic [CHIP_STEP_W-1:0] advance_once, input logic [CHIP_STEP_W-1:0] advance_twice);
    logic [CODE_LENGTH_W-1:0] sum;
    logic [  CHIP_STEP_W-1:0] once;
    logic [  CHIP_STEP_W-1:0] twice;
    sum   = base + CODE_LENGTH_W'(advance);
    once  = CHIP_STEP_W'(base) + advance_once;
    twice = CHIP_STEP_W'(base) + advance_twice;
    if (!twice[CHIP_STEP_W-1]) begin
      return '{chip: CODE_LENGTH_W'(twice), wraps: 2'd2};
    end else if (!once[CHIP_STEP_W-1]) begin
      return '{chip: CODE_LENGTH_W'(once), wraps: 2'd1};
    end
    return '{chip: sum, wraps: 2'd0};
  endfunction

  logic       [CODE_LENGTH_W-1:0] chip_base;
  logic       [     PERIOD_W-1:0] period_base;
  chip_step_t                     running_step;
  chip_step_t                     fresh_step;
  chip_step_t                     slewed_step;
  chip_step_t                     step;
  logic       [     PERIOD_W-1:0] running_period;
  logic       [     PERIOD_W-1:0] slewed_period;
  logic       [              1:0] wraps;

  // A pass that opens an epoch counts from chip 0 of period 0, and a slewed
  // pass from the slewed position. The counts are formed side by side and
  // the pass picks one at the end.
  assign running_step = chip_step(chip_q, b_advance_q, b_once_q, b_twice_q);
  assign fresh_step   = chip_step('0, b_advance_q, b_once_q, b_twice_q);
  assign slewed_step  = chip_step(b_slew_chip_q, b_advance_q, b_once_q, b_twice_q);

  // The period counts one and two on are formed ahead of the wraps, which
  // only pick one
  function automatic logic [PERIOD_W-1:0] period_after(input logic [PERIOD_W-1:0] period,
                                                       input logic [1:0] crossed);
    case (crossed)
      2'd2: return period + PERIOD_W'(2);
      2'd1: return period + PERIOD_W'(1);
      default: return period;
    endcase
  endfunction

  assign running_period = period_after(period_q, running_step.wraps);
  assign slewed_period = period_after(b_slew_period_q, slewed_step.wraps);
  assign wraps = step.wraps;

  always_comb begin
    if (b_pass_q.slew) begin
      chip_base   = b_slew_chip_q;
      period_base = b_slew_period_q;
      step        = slewed_step;
    end else if (b_pass_q.epoch_start) begin
      chip_base   = '0;
      period_base = '0;
      step        = fresh_step;
    end else begin
      chip_base   = chip_q;
      period_base = period_q;
      step        = running_step;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= b_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid_q) begin
      logic [HALF:0] cycles_sum;
      cycles_sum = {1'b0, cycles_low_q} + {1'b0, HALF'(b_cycles_step_q)};

      c_pass_q            <= b_pass_q;
      c_enable_q          <= lane_mask(b_pass_q.op, b_pass_q.first_lane, b_pass_q.end_lane);
      c_code_q            <= b_code_q;
      c_theta_q           <= b_theta_q;
      c_advance_q         <= b_advance_q;
      c_chip_q            <= chip_base;
      c_period_q          <= period_base;
      c_wraps_q           <= wraps;
      c_pilot_length_q    <= pilot_secondary_length[b_pass_q.slot];
      c_data_length_q     <= data_secondary_length[b_pass_q.slot];
      c_slew_pilot_q      <= b_slew_pilot_q;
      c_slew_data_q       <= b_slew_data_q;
      c_cycles_low_q      <= cycles_low_q;
      c_cycles_carry_q    <= cycles_sum[HALF];
      c_cycles_negative_q <= b_cycles_step_q[3];
      cycles_low_q        <= cycles_sum[HALF-1:0];

      for (int lane = 0; lane < NUM_LANES; lane++) begin
        logic [  HALF:0] code_high;
        logic [HALF-1:0] theta_high;
        code_high  = {1'b0, b_code_q[31:HALF]} + {1'b0, b_code_offset_q[lane][HALF-1:0]} +
            (HALF + 1)'(b_code_lane_low_q[lane][HALF]);
        theta_high = b_theta_q[31:HALF] + b_carrier_offset_q[lane] +
            HALF'(b_theta_lane_low_q[lane][HALF]);
        c_lane_fraction_q[lane] <= {code_high[HALF-1:0], b_code_lane_low_q[lane][HALF-1:0]};
        c_lane_advance_q[lane]  <= ADVANCE_W'(b_code_offset_q[lane][MULT_W-HALF-1:HALF]) +
            ADVANCE_W'(code_high[HALF]);
        c_carrier_index_q[lane] <= 6'(theta_high >> (HALF - 6));
      end

      if (b_pass_q.op == OP_LOAD) begin
        chip_q              <= load_phase[b_pass_q.slot].chip;
        period_q            <= load_phase[b_pass_q.slot].period;
        cycles_low_q        <= load_phase[b_pass_q.slot].carrier_cycles[HALF-1:0];
        c_cycles_carry_q    <= 1'b0;
        c_cycles_negative_q <= 1'b0;
      end else begin
        chip_q <= step.chip;
        if (b_pass_q.slew) begin
          period_q <= slewed_period;
        end else if (b_pass_q.epoch_start) begin
          period_q <= PERIOD_W'(fresh_step.wraps);
        end else begin
          period_q <= running_period;
        end
      end
    end
  end

  assign wipe_valid         = c_valid_q;
  assign wipe_pass          = c_pass_q;
  assign wipe_enable        = c_enable_q;
  assign wipe_carrier_index = c_carrier_index_q;

  // ==========================================================================
  // Stage D: secondary indices, upper cycle half and 12 times each phase
  // ==========================================================================

  // The secondary indices follow the chip counter one stage later, on the
  // registered wrap count, to keep the wrap compare and the modulo add in
  // separate cycles.
  logic   [SECONDARY_W-1:0]                  pilot_secondary_q;
  logic   [SECONDARY_W-1:0]                  data_secondary_q;
  logic   [SECONDARY_W-1:0]                  pilot_secondary_next;
  logic   [SECONDARY_W-1:0]                  data_secondary_next;
  half_t                                     cycles_high_q;

  logic                                      d_valid_q;
  pass_t                                     d_pass_q;
  phase_t                                    d_phase_q;
  logic   [  NUM_LANES-1:0]                  d_enable_q;
  logic   [  ADVANCE_W-1:0]                  d_advance_q;
  logic   [  NUM_LANES-1:0][CHIP_FRAC_W-1:0] d_lane_fraction_q;
  logic   [  NUM_LANES-1:0][  ADVANCE_W-1:0] d_lane_advance_q;
  logic   [  NUM_LANES-1:0]                  d_twelve_carry_q;

  // A slewed pass counts on from the secondary indices of the slewed window.
  // Both counts are formed and the slew flag picks one, which keeps it off
  // the modulo adds.
  always_comb begin
    if (c_pass_q.slew) begin
      pilot_secondary_next = secondary_wrap(c_slew_pilot_q, c_wraps_q, c_pilot_length_q);
      data_secondary_next  = secondary_wrap(c_slew_data_q, c_wraps_q, c_data_length_q);
    end else begin
      pilot_secondary_next = secondary_wrap(pilot_secondary_q, c_wraps_q, c_pilot_length_q);
      data_secondary_next  = secondary_wrap(data_secondary_q, c_wraps_q, c_data_length_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= c_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (c_valid_q) begin
      half_t cycles_step_high;
      cycles_step_high = c_cycles_negative_q ? '1 : '0;

      d_pass_q <= c_pass_q;
      d_enable_q <= c_enable_q;
      d_advance_q <= c_advance_q;
      d_lane_fraction_q <= c_lane_fraction_q;
      d_lane_advance_q <= c_lane_advance_q;
      d_phase_q <= '{
          fraction: c_code_q,
          carrier_phase: c_theta_q,
          carrier_cycles: {cycles_high_q, c_cycles_low_q},
          chip: c_chip_q,
          period: c_period_q,
          pilot_secondary: pilot_secondary_q,
          data_secondary: data_secondary_q
      };

      if (c_pass_q.op == OP_LOAD) begin
        pilot_secondary_q <= load_phase[c_pass_q.slot].pilot_secondary;
        data_secondary_q  <= load_phase[c_pass_q.slot].data_secondary;
      end else begin
        pilot_secondary_q <= pilot_secondary_next;
        data_secondary_q  <= data_secondary_next;
      end

      cycles_high_q <= cycles_high_q + cycles_step_high + HALF'(c_cycles_carry_q);
      if (c_pass_q.op == OP_LOAD) begin
        cycles_high_q <= load_phase[c_pass_q.slot].carrier_cycles[31:HALF];
      end

      for (int lane = 0; lane < NUM_LANES; lane++) begin
        logic [24:0] low_sum;
        low_sum = {1'b0, c_lane_fraction_q[lane][20:0], 3'b000} +
            {1'b0, c_lane_fraction_q[lane][21:0], 2'b00};
        d_twelve_carry_q[lane] <= 1'(low_sum >> 24);
      end
    end
  end

  assign state_valid = d_valid_q;
  assign state_pass  = d_pass_q;
  assign state_phase = d_phase_q;

  // ==========================================================================
  // Stage E: lookup fields
  // ==========================================================================

  logic e_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      e_valid_q <= 1'b0;
    end else begin
      e_valid_q <= d_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (d_valid_q) begin
      lookup_pass    <= d_pass_q;
      lookup_advance <= d_advance_q;
      lookup_enable  <= d_enable_q;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lookup_index[lane]      <= WINDOW_INDEX_W'(REPLICA_BACK_CHIPS) +
            WINDOW_INDEX_W'(d_lane_advance_q[lane]);
        lookup_fraction[lane] <= d_lane_fraction_q[lane][31:24];
        lookup_subcarrier[lane] <= d_lane_fraction_q[lane][29:21] + d_lane_fraction_q[lane][30:22] +
            SUBCARRIER_W'(d_twelve_carry_q[lane]);
      end
    end
  end

  assign lookup_valid = e_valid_q;

endmodule
