// ============================================================================
// kg_time_tic.sv : TIC generator
// ============================================================================

module kg_time_tic
  import kg_pkg::*;
  import kg_time_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Registers
    input logic               periodic,
    input logic [       31:0] period,
    input logic [COUNT_W-1:0] next_count,
    input logic               arm,
    input logic               now,
    input logic               refused_clear,

    // Timebase
    input logic               restart,
    input logic               open,
    input logic [COUNT_W-1:0] latest,
    input logic [COUNT_W-1:0] first_count,

    // Slots in use
    input logic [TIC_SLOTS-1:0] slot_busy,

    // New TIC
    output logic                    set_valid,
    output logic [  TIC_SLOT_W-1:0] set_slot,
    output logic [     COUNT_W-1:0] set_count,
    output logic [TIC_NUMBER_W-1:0] set_number,

    // Status
    output logic                    armed,
    output logic                    refused,
    output logic [TIC_NUMBER_W-1:0] number
);

  localparam int HALF_W = COUNT_W / 2;
  localparam int SETTLE_CYCLES = 3;

  typedef logic [HALF_W-1:0] half_t;

  typedef enum logic [3:0] {
    ST_IDLE       = 4'd0,
    ST_ARM_LOW    = 4'd1,
    ST_ARM_HIGH   = 4'd2,
    ST_MAX_LOW    = 4'd3,
    ST_MAX_HIGH   = 4'd4,
    ST_DECIDE     = 4'd5,
    ST_SPACE_LOW  = 4'd6,
    ST_SPACE_HIGH = 4'd7,
    ST_REARM_LOW  = 4'd8,
    ST_REARM_HIGH = 4'd9,
    ST_DUE_LOW    = 4'd10,
    ST_DUE_HIGH   = 4'd11,
    ST_SETTLE     = 4'd12
  } state_e;

  // ==========================================================================
  // Newest sample, plus the lead and rounded
  // ==========================================================================

  // Every 64-bit sum and compare is split into halves over two cycles. The
  // reached flag and the rounded count leave the pipeline together, so both
  // come from the same newest count. The low half of each sum is added in
  // quarters, the upper quarter with and without the carry.
  localparam int QUARTER_W = HALF_W / 2;

  typedef logic [QUARTER_W-1:0] quarter_t;

  logic     [QUARTER_W:0] lead_low_q;
  logic     [QUARTER_W:0] ceil_low_q;
  quarter_t               latest_quarter_q;
  quarter_t               latest_carried_q;
  logic                   latest_full_q;
  half_t                  latest_high_q;
  half_t                  lead_half;
  /* verilator lint_off UNUSEDSIGNAL */
  // The alignment bits are replaced by zeros
  half_t                  ceil_half;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   lead_carry;
  logic                   ceil_carry;
  logic     [COUNT_W-1:0] lead_q;
  logic     [COUNT_W-1:0] ceil_q;
  logic     [COUNT_W-1:0] ceil_compared_q;
  logic     [COUNT_W-1:0] ceil_ready_q;
  logic                   due_low_ge_q;
  logic                   due_high_gt_q;
  logic                   due_high_eq_q;
  logic                   reached_q;
  logic     [COUNT_W-1:0] due_q;

  assign lead_half = {
    lead_low_q[QUARTER_W] ? latest_carried_q : latest_quarter_q, lead_low_q[QUARTER_W-1:0]
  };
  assign ceil_half = {
    ceil_low_q[QUARTER_W] ? latest_carried_q : latest_quarter_q, ceil_low_q[QUARTER_W-1:0]
  };
  assign lead_carry = lead_low_q[QUARTER_W] && latest_full_q;
  assign ceil_carry = ceil_low_q[QUARTER_W] && latest_full_q;

  always_ff @(posedge clk) begin
    lead_low_q <= {1'b0, latest[QUARTER_W-1:0]} + (QUARTER_W + 1)'(TIC_LEAD);
    ceil_low_q <= {1'b0, latest[QUARTER_W-1:0]} + (QUARTER_W + 1)'(TIC_LEAD_CEIL);
    latest_quarter_q <= latest[HALF_W-1:QUARTER_W];
    latest_carried_q <= latest[HALF_W-1:QUARTER_W] + quarter_t'(1);
    latest_full_q <= latest[HALF_W-1:QUARTER_W] == '1;
    latest_high_q <= latest[COUNT_W-1:HALF_W];

    lead_q <= {latest_high_q + half_t'(lead_carry), lead_half};
    ceil_q <= {latest_high_q + half_t'(ceil_carry), ceil_half[HALF_W-1:TIC_ALIGN], TIC_ALIGN'(0)};

    due_low_ge_q <= lead_q[HALF_W-1:0] >= due_q[HALF_W-1:0];
    due_high_gt_q <= lead_q[COUNT_W-1:HALF_W] > due_q[COUNT_W-1:HALF_W];
    due_high_eq_q <= lead_q[COUNT_W-1:HALF_W] == due_q[COUNT_W-1:HALF_W];
    ceil_compared_q <= ceil_q;

    reached_q <= due_high_gt_q || (due_high_eq_q && due_low_ge_q);
    ceil_ready_q <= ceil_compared_q;
  end

  // ==========================================================================
  // Periodic step
  // ==========================================================================

  // The period is a register setting. It is rounded up to a multiple of 8
  // over two cycles, with the upper half incremented beside the lower.
  localparam int PERIOD_SPLIT = 16;

  localparam int PERIOD_LOW_W = PERIOD_SPLIT - TIC_ALIGN;
  localparam int PERIOD_HIGH_W = 32 - PERIOD_SPLIT;

  logic [31:0] period_q;
  logic [PERIOD_LOW_W:0] period_low_q;
  logic [PERIOD_HIGH_W:0] period_high_q;
  logic [PERIOD_HIGH_W:0] period_high_up_q;
  logic [HALF_W:0] period_ceil_q;
  logic [HALF_W:0] period_step_q;
  logic [HALF_W:0] period_ceil;

  assign period_ceil = {
    period_low_q[PERIOD_LOW_W] ? period_high_up_q : period_high_q,
    period_low_q[PERIOD_LOW_W-1:0],
    TIC_ALIGN'(0)
  };

  always_ff @(posedge clk) begin
    period_q <= period;
    period_low_q     <= {1'b0, period_q[PERIOD_SPLIT-1:TIC_ALIGN]} +
        (PERIOD_LOW_W + 1)'(period_q[TIC_ALIGN-1:0] != '0);
    period_high_q <= {1'b0, period_q[31:PERIOD_SPLIT]};
    period_high_up_q <= {1'b0, period_q[31:PERIOD_SPLIT]} + 1'b1;
    period_ceil_q <= period_ceil;
    period_step_q <= (period_ceil_q < (HALF_W + 1)'(TIC_SPACING)) ? (HALF_W + 1)'(TIC_SPACING) :
        period_ceil_q;
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  typedef enum logic {
    SOURCE_NOW   = 1'b0,
    SOURCE_ARMED = 1'b1
  } source_e;

  state_e                     state_q;
  source_e                    source_q;
  logic    [             1:0] now_waiting_q;
  logic                       arm_request_q;
  logic    [     COUNT_W-1:0] arm_value_q;
  logic                       armed_q;
  logic    [     COUNT_W-1:0] arm_count_q;
  logic                       previous_valid_q;
  logic    [     COUNT_W-1:0] spacing_q;
  logic    [     COUNT_W-1:0] work_q;
  logic    [     COUNT_W-1:0] base_q;
  logic                       rearm_q;
  logic                       carry_q;
  logic                       low_ge_q;
  logic                       high_gt_q;
  logic                       high_eq_q;
  logic    [TIC_NUMBER_W-1:0] number_q;
  logic                       refused_q;
  logic    [             1:0] settle_q;
  logic                       full;
  logic                       refuse;
  logic                       now_waiting;
  logic                       now_take;
  logic                       now_repost;
  logic    [             2:0] now_sum;
  logic                       now_overflow;
  logic    [  TIC_SLOT_W-1:0] free_slot;
  logic    [        HALF_W:0] low_sum;
  half_t                      arm_high_q;
  half_t                      arm_carried_q;
  half_t                      rearm_high_q;
  half_t                      rearm_carried_q;

  assign full = &slot_busy;
  assign free_slot = slot_busy[0] ? TIC_SLOT_W'(1) : TIC_SLOT_W'(0);

  // TIC_NOW writes are counted, so one that comes while another is on its
  // way is decided in turn. A restart sends a TIC_NOW in progress back to
  // the count. Past three waiting, a write is refused at once, because the
  // two before it fill both slots.
  assign now_waiting = now_waiting_q != '0;
  assign now_take = (state_q == ST_IDLE) && !restart && !arm_request_q && now_waiting;
  assign now_repost = restart && (source_q == SOURCE_NOW) &&
      (state_q inside {ST_MAX_LOW, ST_MAX_HIGH, ST_DECIDE});
  assign now_sum = 3'(now_waiting_q) + 3'(now) + 3'(now_repost) - 3'(now_take);
  assign now_overflow = now_sum > 3'd3;

  // A TIC_NOW while the timebase is closed, or any TIC with both slots
  // busy, is refused
  assign refuse = (now_take && !open) ||
      (state_q == ST_DECIDE && !restart && source_q == SOURCE_NOW && !open) ||
      (state_q == ST_DECIDE && open && full && !restart) || now_overflow;
  assign set_valid = (state_q == ST_DECIDE) && open && !full && !restart;
  assign set_slot = free_slot;
  assign set_count = work_q;
  assign set_number = number_q + 1'b1;

  always_comb begin
    case (state_q)
      ST_ARM_LOW:   low_sum = {1'b0, arm_value_q[HALF_W-1:0]} + (HALF_W + 1)'(7);
      ST_SPACE_LOW: low_sum = {1'b0, work_q[HALF_W-1:0]} + (HALF_W + 1)'(TIC_SPACING);
      default:      low_sum = {1'b0, base_q[HALF_W-1:0]} + {1'b0, period_step_q[HALF_W-1:0]};
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q          <= ST_IDLE;
      source_q         <= SOURCE_NOW;
      now_waiting_q    <= '0;
      arm_request_q    <= 1'b0;
      armed_q          <= 1'b0;
      previous_valid_q <= 1'b0;
      rearm_q          <= 1'b0;
      number_q         <= '0;
      refused_q        <= 1'b0;
      settle_q         <= '0;
      due_q            <= '1;
    end else begin
      now_waiting_q <= now_overflow ? 2'd3 : now_sum[1:0];
      if (arm) begin
        arm_request_q <= 1'b1;
      end
      if (refuse) begin
        refused_q <= 1'b1;
      end else if (refused_clear) begin
        refused_q <= 1'b0;
      end

      if (restart) begin
        // Forget the previous TIC and work the due count out again. A
        // periodic series starts over at the restart count, and an arm in
        // progress is taken again.
        previous_valid_q <= 1'b0;
        if (state_q inside {ST_ARM_LOW, ST_ARM_HIGH}) begin
          arm_request_q <= 1'b1;
        end
        if (periodic && armed_q) begin
          arm_count_q <= first_count;
        end
        state_q <= ST_DUE_LOW;
      end else begin
        case (state_q)
          ST_IDLE: begin
            if (arm_request_q) begin
              arm_request_q <= arm;
              state_q       <= ST_ARM_LOW;
            end else if (now_waiting && open) begin
              source_q <= SOURCE_NOW;
              work_q   <= ceil_ready_q;
              state_q  <= previous_valid_q ? ST_MAX_LOW : ST_DECIDE;
            end else if (!now_waiting && armed_q && open && reached_q) begin
              source_q <= SOURCE_ARMED;
              work_q   <= ceil_ready_q;
              state_q  <= previous_valid_q ? ST_MAX_LOW : ST_DECIDE;
            end
          end

          // The high halves, with and without the carry, are added in the
          // low step by the registers below, off the state decode.
          ST_ARM_LOW: begin
            arm_count_q[HALF_W-1:0] <= {low_sum[HALF_W-1:TIC_ALIGN], TIC_ALIGN'(0)};
            carry_q                 <= low_sum[HALF_W];
            state_q                 <= ST_ARM_HIGH;
          end

          ST_ARM_HIGH: begin
            arm_count_q[COUNT_W-1:HALF_W] <= carry_q ? arm_carried_q : arm_high_q;
            armed_q                       <= 1'b1;
            state_q                       <= ST_DUE_LOW;
          end

          // T is at least the previous TIC plus the spacing
          ST_MAX_LOW: begin
            low_ge_q  <= work_q[HALF_W-1:0] >= spacing_q[HALF_W-1:0];
            high_gt_q <= work_q[COUNT_W-1:HALF_W] > spacing_q[COUNT_W-1:HALF_W];
            high_eq_q <= work_q[COUNT_W-1:HALF_W] == spacing_q[COUNT_W-1:HALF_W];
            state_q   <= ST_MAX_HIGH;
          end

          ST_MAX_HIGH: begin
            if (!(high_gt_q || (high_eq_q && low_ge_q))) begin
              work_q <= spacing_q;
            end
            state_q <= ST_DECIDE;
          end

          ST_DECIDE: begin
            // The base is read only on the way to the steps below, so it is
            // loaded whatever the timebase does
            base_q <= full ? due_q : work_q;
            if (!open) begin
              // Closed since the request: a TIC_NOW is refused, an armed TIC
              // waits for the opening
              state_q <= ST_IDLE;
            end else if (full) begin
              if (source_q == SOURCE_NOW) begin
                state_q <= ST_IDLE;
              end else if (periodic) begin
                rearm_q <= 1'b0;
                state_q <= ST_REARM_LOW;
              end else begin
                armed_q <= 1'b0;
                state_q <= ST_IDLE;
              end
            end else begin
              number_q         <= number_q + 1'b1;
              previous_valid_q <= 1'b1;
              if (source_q == SOURCE_NOW) begin
                rearm_q <= 1'b0;
              end else begin
                rearm_q <= periodic;
                armed_q <= periodic;
              end
              state_q <= ST_SPACE_LOW;
            end
          end

          ST_SPACE_LOW: begin
            spacing_q[HALF_W-1:0] <= low_sum[HALF_W-1:0];
            carry_q               <= low_sum[HALF_W];
            state_q               <= ST_SPACE_HIGH;
          end

          ST_SPACE_HIGH: begin
            spacing_q[COUNT_W-1:HALF_W] <= work_q[COUNT_W-1:HALF_W] + half_t'(carry_q);
            state_q                     <= rearm_q ? ST_REARM_LOW : ST_DUE_LOW;
          end

          // Next periodic TIC, a period after the TIC set or refused
          ST_REARM_LOW: begin
            arm_count_q[HALF_W-1:0] <= low_sum[HALF_W-1:0];
            carry_q                 <= low_sum[HALF_W];
            state_q                 <= ST_REARM_HIGH;
          end

          ST_REARM_HIGH: begin
            arm_count_q[COUNT_W-1:HALF_W] <= carry_q ? rearm_carried_q : rearm_high_q;
            state_q                       <= ST_DUE_LOW;
          end

          // Due count, the armed count held back by the spacing
          ST_DUE_LOW: begin
            low_ge_q  <= arm_count_q[HALF_W-1:0] >= spacing_q[HALF_W-1:0];
            high_gt_q <= arm_count_q[COUNT_W-1:HALF_W] > spacing_q[COUNT_W-1:HALF_W];
            high_eq_q <= arm_count_q[COUNT_W-1:HALF_W] == spacing_q[COUNT_W-1:HALF_W];
            state_q   <= ST_DUE_HIGH;
          end

          ST_DUE_HIGH: begin
            if (previous_valid_q && !(high_gt_q || (high_eq_q && low_ge_q))) begin
              due_q <= spacing_q;
            end else begin
              due_q <= arm_count_q;
            end
            settle_q <= 2'(SETTLE_CYCLES);
            state_q  <= ST_SETTLE;
          end

          // Lets the reached flag catch up with the new due count
          default: begin
            if (settle_q == '0) begin
              state_q <= ST_IDLE;
            end else begin
              settle_q <= settle_q - 1'b1;
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (arm) begin
      arm_value_q <= next_count;
    end
  end

  // High halves for the high steps. Their operands hold still through the
  // low step, so these registers are loaded in every cycle.
  always_ff @(posedge clk) begin
    arm_high_q      <= arm_value_q[COUNT_W-1:HALF_W];
    arm_carried_q   <= arm_value_q[COUNT_W-1:HALF_W] + half_t'(1);
    rearm_high_q    <= base_q[COUNT_W-1:HALF_W] + half_t'(period_step_q[HALF_W]);
    rearm_carried_q <= base_q[COUNT_W-1:HALF_W] + half_t'(period_step_q[HALF_W]) + half_t'(1);
  end

  assign armed   = armed_q || arm_request_q || (state_q inside {ST_ARM_LOW, ST_ARM_HIGH});
  assign refused = refused_q;
  assign number  = number_q;

endmodule
