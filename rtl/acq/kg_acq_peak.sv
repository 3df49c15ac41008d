// ============================================================================
// kg_acq_peak.sv : peak, second peak, noise floor and best bin
// ============================================================================

module kg_acq_peak
  import kg_pkg::*;
  import kg_acq_accum_pkg::*;
#(
    parameter int RESULT_DEPTH = 5
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                  start,
    input logic [ACQ_SIZE_W-1:0] size_log2,
    input logic [          13:0] window,

    input logic      item_valid,
    input acq_item_t item,

    output logic            bin_valid,
    input  logic            bin_ready,
    output acq_bin_result_t bin_result,

    output logic            summary_valid,
    input  logic            summary_ready,
    output acq_bin_result_t summary
);

  localparam int NOISE_W = POWER_W + CELL_W + 2;
  localparam int NOISE_LOW_W = NOISE_W / 2;
  localparam int NOISE_HIGH_W = NOISE_W - NOISE_LOW_W;
  localparam int TERM_W = POWER_W + 2;
  localparam int TERM_LOW_W = TERM_W / 2;
  localparam int TERM_HIGH_W = TERM_W - TERM_LOW_W;
  localparam int SCAN_DELAY = 2;

  typedef logic [CELL_W-1:0] cell_t;

  // ==========================================================================
  // Job settings
  // ==========================================================================

  logic  [ACQ_SIZE_W-1:0] size_log2_q;
  cell_t                  cell_mask_q;
  cell_t                  half_q;
  logic  [      CELL_W:0] window_q;
  logic  [      CELL_W:0] window_far_q;

  // Distances up to the window are near. The far bound N - W is kept one
  // bit wider so that a window of N or more leaves no cell far.
  always_ff @(posedge clk) begin
    if (start) begin
      size_log2_q <= size_log2;
      cell_mask_q <= cell_t'((1 << size_log2) - 1);
      half_q <= cell_t'(1 << (size_log2 - 1'b1));
      window_q <= (CELL_W + 1)'(window);
      window_far_q <= ((CELL_W + 1)'(1 << size_log2) > (CELL_W + 1)'(window)) ?
          (CELL_W + 1)'(1 << size_log2) - (CELL_W + 1)'(window) : '0;
    end
  end

  // ==========================================================================
  // Peak of the last block
  // ==========================================================================

  typedef struct packed {
    power_t               value;
    cell_t                code_phase;
    logic [BIN_W-1:0]     bin;
    logic [ACQ_EXP_W-1:0] exponent;
    logic                 saturated;
  } peak_t;

  logic  candidate_valid_q;
  logic  candidate_first_q;
  logic  candidate_last_q;
  peak_t candidate_q;
  peak_t leader_q;
  peak_t leader_next;
  peak_t finished_next;
  peak_t finished_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      candidate_valid_q <= 1'b0;
    end else begin
      candidate_valid_q <= item_valid && item.peak;
    end
  end

  // On equal values the lower code phase stays, so cell 2t wins over 2t + 1
  always_ff @(posedge clk) begin
    if (item_valid && item.peak) begin
      candidate_first_q      <= item.pass_first;
      candidate_last_q       <= item.pass_last;
      candidate_q.value      <= item.new_odd_larger ? item.new_value[1] : item.new_value[0];
      candidate_q.code_phase <= {item.pair, item.new_odd_larger};
      candidate_q.bin        <= item.bin;
      candidate_q.exponent   <= item.exponent;
      candidate_q.saturated  <= item.saturated;
    end
  end

  // Compare in halves
  // The halves are compared side by side, so the select that fans out to
  // both registers below follows a 16-bit compare instead of a 32-bit one.
  localparam int VALUE_HALF_W = POWER_W / 2;

  (* keep *)logic upper_greater;
  (* keep *)logic upper_equal;
  (* keep *)logic lower_greater;
  logic candidate_leads;

  assign upper_greater = candidate_q.value[POWER_W-1:VALUE_HALF_W] >
      leader_q.value[POWER_W-1:VALUE_HALF_W];
  assign upper_equal = candidate_q.value[POWER_W-1:VALUE_HALF_W] ==
      leader_q.value[POWER_W-1:VALUE_HALF_W];
  assign lower_greater = candidate_q.value[VALUE_HALF_W-1:0] > leader_q.value[VALUE_HALF_W-1:0];
  assign candidate_leads = candidate_first_q || upper_greater || (upper_equal && lower_greater);

  // The saturation of a bin is complete only with its last cycle
  always_comb begin
    leader_next = candidate_leads ? candidate_q : leader_q;
    finished_next = leader_next;
    finished_next.saturated = candidate_q.saturated;
  end

  always_ff @(posedge clk) begin
    if (candidate_valid_q) begin
      leader_q <= leader_next;
    end
    if (candidate_valid_q && candidate_last_q) begin
      finished_q <= finished_next;
    end
  end

  // ==========================================================================
  // Scan of the finished bin
  // ==========================================================================

  // The scan runs SCAN_DELAY cycles behind the accumulator so that the peak
  // of the bin it reads has settled, even when its first cycle follows the
  // last cycle of that bin at once. Scans can follow each other without a
  // gap, so each stage keeps what belongs to the scan of its own cycle.
  typedef struct packed {
    logic              first;
    logic              last;
    logic              final_scan;
    logic [PAIR_W-1:0] pair;
    power_pair_t       value;
  } scan_t;

  logic        [SCAN_DELAY-1:0] delay_valid_q;
  scan_t                        delay_q            [SCAN_DELAY];
  peak_t                        target_q;
  peak_t                        closing_target_q;
  logic                         distance_valid_q;
  logic                         distance_first_q;
  logic                         distance_last_q;
  logic                         distance_final_q;
  power_pair_t                  distance_value_q;
  cell_t       [           1:0] distance_q;
  logic                         window_valid_q;
  logic                         window_first_q;
  logic                         window_last_q;
  logic                         window_final_q;
  power_pair_t                  window_value_q;
  logic        [           1:0] far_q;
  logic        [           1:0] mirror_near_q;
  logic                         pick_valid_q;
  logic                         pick_first_q;
  logic                         pick_last_q;
  logic                         pick_final_q;
  power_pair_t                  pick_far_q;
  logic                         half_valid_q;
  logic                         half_first_q;
  logic                         half_last_q;
  logic                         half_final_q;
  power_t                       half_second_q;
  logic        [  TERM_LOW_W:0] half_low_q;
  logic                         term_valid_q;
  logic                         term_last_q;
  logic                         term_final_q;
  power_t                       second_candidate_q;
  logic        [      TERM_W:0] noise_term_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      delay_valid_q    <= '0;
      distance_valid_q <= 1'b0;
      window_valid_q   <= 1'b0;
      pick_valid_q     <= 1'b0;
      half_valid_q     <= 1'b0;
      term_valid_q     <= 1'b0;
    end else begin
      delay_valid_q    <= {delay_valid_q[SCAN_DELAY-2:0], item_valid && item.scan};
      distance_valid_q <= delay_valid_q[SCAN_DELAY-1];
      window_valid_q   <= distance_valid_q;
      pick_valid_q     <= window_valid_q;
      half_valid_q     <= pick_valid_q;
      term_valid_q     <= half_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    delay_q[0].first      <= item.pass_first;
    delay_q[0].last       <= item.pass_last;
    delay_q[0].final_scan <= item.final_scan;
    delay_q[0].pair       <= item.pair;
    delay_q[0].value      <= item.old_value;
    for (int stage = 1; stage < SCAN_DELAY; stage++) begin
      delay_q[stage] <= delay_q[stage-1];
    end
  end

  // The bin under scan is taken from the finished peak at its first cycle
  always_ff @(posedge clk) begin
    if (delay_valid_q[0] && delay_q[0].first) begin
      target_q <= finished_q;
    end
    if (delay_valid_q[SCAN_DELAY-1] && delay_q[SCAN_DELAY-1].last) begin
      closing_target_q <= target_q;
    end
  end

  // Circular distance from the peak
  always_ff @(posedge clk) begin
    distance_first_q <= delay_q[SCAN_DELAY-1].first;
    distance_last_q  <= delay_q[SCAN_DELAY-1].last;
    distance_final_q <= delay_q[SCAN_DELAY-1].final_scan;
    distance_value_q <= delay_q[SCAN_DELAY-1].value;
    for (int lane = 0; lane < 2; lane++) begin
      distance_q[lane] <= ({delay_q[SCAN_DELAY-1].pair, 1'(lane)} - target_q.code_phase) & cell_mask_q;
    end
  end

  function automatic logic is_near(input cell_t distance, input logic [CELL_W:0] near_limit,
                                   input logic [CELL_W:0] far_limit);
    return ({1'b0, distance} <= near_limit) || ({1'b0, distance} >= far_limit);
  endfunction

  // The cell half a block away is at distance d xor N/2
  always_ff @(posedge clk) begin
    window_first_q <= distance_first_q;
    window_last_q  <= distance_last_q;
    window_final_q <= distance_final_q;
    window_value_q <= distance_value_q;
    for (int lane = 0; lane < 2; lane++) begin
      far_q[lane]         <= !is_near(distance_q[lane], window_q, window_far_q);
      mirror_near_q[lane] <= is_near(distance_q[lane] ^ half_q, window_q, window_far_q);
    end
  end

  // A near cell is replaced by the cell half a block away, so a cell counts
  // once when it is far and once more when its mirror is near.
  logic   [1:0][TERM_W-1:0] term;
  power_t                   far_value0;
  power_t                   far_value1;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      case ({
        far_q[lane], mirror_near_q[lane]
      })
        2'b11: term[lane] = {1'b0, window_value_q[lane], 1'b0};
        2'b10, 2'b01: term[lane] = TERM_W'(window_value_q[lane]);
        default: term[lane] = '0;
      endcase
    end
  end

  assign far_value0 = far_q[0] ? window_value_q[0] : '0;
  assign far_value1 = far_q[1] ? window_value_q[1] : '0;

  // The terms are registered, then summed in halves, so that no stage holds
  // a wide add behind a select.
  logic [1:0][     TERM_W-1:0] pick_term_q;
  logic [1:0][TERM_HIGH_W-1:0] half_high_q;

  always_ff @(posedge clk) begin
    pick_first_q  <= window_first_q;
    pick_last_q   <= window_last_q;
    pick_final_q  <= window_final_q;
    pick_term_q   <= term;
    pick_far_q[0] <= far_value0;
    pick_far_q[1] <= far_value1;
  end

  always_ff @(posedge clk) begin
    half_first_q <= pick_first_q;
    half_last_q <= pick_last_q;
    half_final_q <= pick_final_q;
    half_second_q <= (pick_far_q[1] > pick_far_q[0]) ? pick_far_q[1] : pick_far_q[0];
    half_low_q <= {1'b0, pick_term_q[0][TERM_LOW_W-1:0]} + {1'b0, pick_term_q[1][TERM_LOW_W-1:0]};
    half_high_q[0] <= pick_term_q[0][TERM_W-1:TERM_LOW_W];
    half_high_q[1] <= pick_term_q[1][TERM_W-1:TERM_LOW_W];
  end

  // The first flag is copied per use to keep each copy's fan-out low. The
  // copies carry dont_touch so that synthesis keeps them apart.
  (* dont_touch = "true" *)logic term_first_second_q;
  (* dont_touch = "true" *)logic term_first_low_q;
  (* dont_touch = "true" *)logic term_first_high_q;

  always_ff @(posedge clk) begin
    term_first_second_q <= half_first_q;
    term_first_low_q <= half_first_q;
    term_first_high_q <= half_first_q;
    term_last_q <= half_last_q;
    term_final_q <= half_final_q;
    second_candidate_q <= half_second_q;
    noise_term_q <= {
      {1'b0, half_high_q[0]} + {1'b0, half_high_q[1]} + (TERM_HIGH_W + 1)'(half_low_q[TERM_LOW_W]),
      half_low_q[TERM_LOW_W-1:0]
    };
  end

  // ==========================================================================
  // Second peak and noise sum
  // ==========================================================================

  power_t                    second_q;
  power_t                    second_next;
  logic   [ NOISE_LOW_W-1:0] noise_low_q;
  logic   [NOISE_HIGH_W-1:0] noise_high_q;
  logic                      noise_carry_q;
  logic   [   NOISE_LOW_W:0] noise_low_sum;
  logic   [NOISE_HIGH_W-1:0] noise_high_next;

  // Compared in halves, as the peak above
  (* keep *)logic                      second_upper_greater;
  (* keep *)logic                      second_upper_equal;
  (* keep *)logic                      second_lower_greater;

  assign second_upper_greater = second_candidate_q[POWER_W-1:VALUE_HALF_W] >
      second_q[POWER_W-1:VALUE_HALF_W];
  assign second_upper_equal = second_candidate_q[POWER_W-1:VALUE_HALF_W] ==
      second_q[POWER_W-1:VALUE_HALF_W];
  assign second_lower_greater = second_candidate_q[VALUE_HALF_W-1:0] > second_q[VALUE_HALF_W-1:0];
  assign second_next = (term_first_second_q || second_upper_greater ||
      (second_upper_equal && second_lower_greater)) ? second_candidate_q : second_q;

  // The noise sum is carry-split: the carry of the low half joins the high
  // half one cycle later. Each half is a carry-select add of two quarters,
  // and the first term of a bin bypasses the adders instead of clearing
  // their inputs. The keep attributes stop synthesis from merging the
  // quarters back into one carry chain.
  localparam int LOW_QUARTER_W = NOISE_LOW_W / 2;
  localparam int LOW_UPPER_W = NOISE_LOW_W - LOW_QUARTER_W;
  localparam int HIGH_QUARTER_W = NOISE_HIGH_W / 2;
  localparam int HIGH_UPPER_W = NOISE_HIGH_W - HIGH_QUARTER_W;

  logic [ NOISE_LOW_W-1:0] low_term;
  logic [NOISE_HIGH_W-1:0] high_term;

  assign low_term  = noise_term_q[NOISE_LOW_W-1:0];
  assign high_term = NOISE_HIGH_W'(noise_term_q[TERM_W:NOISE_LOW_W]);

  // Low half
  (* keep *)logic [LOW_QUARTER_W:0] low_quarter;
  (* keep *)logic [  LOW_UPPER_W:0] low_upper_carry0;
  (* keep *)logic [  LOW_UPPER_W:0] low_upper_carry1;

  assign low_quarter = {1'b0, noise_low_q[LOW_QUARTER_W-1:0]} + {1'b0, low_term[LOW_QUARTER_W-1:0]};
  assign low_upper_carry0 = {1'b0, noise_low_q[NOISE_LOW_W-1:LOW_QUARTER_W]} +
      {1'b0, low_term[NOISE_LOW_W-1:LOW_QUARTER_W]};
  assign low_upper_carry1 = {1'b0, noise_low_q[NOISE_LOW_W-1:LOW_QUARTER_W]} +
      {1'b0, low_term[NOISE_LOW_W-1:LOW_QUARTER_W]} + (LOW_UPPER_W + 1)'(1);
  assign noise_low_sum = term_first_low_q ? {1'b0, low_term} : {
    (low_quarter[LOW_QUARTER_W] ? low_upper_carry1 : low_upper_carry0),
    low_quarter[LOW_QUARTER_W-1:0]
  };

  // High half
  (* keep *)logic [HIGH_QUARTER_W:0] high_quarter;
  (* keep *)logic [HIGH_UPPER_W-1:0] high_upper_carry0;
  (* keep *)logic [HIGH_UPPER_W-1:0] high_upper_carry1;

  assign high_quarter = {1'b0, noise_high_q[HIGH_QUARTER_W-1:0]} +
      {1'b0, high_term[HIGH_QUARTER_W-1:0]} + (HIGH_QUARTER_W + 1)'(noise_carry_q);
  assign high_upper_carry0 = noise_high_q[NOISE_HIGH_W-1:HIGH_QUARTER_W] +
      high_term[NOISE_HIGH_W-1:HIGH_QUARTER_W];
  assign high_upper_carry1 = noise_high_q[NOISE_HIGH_W-1:HIGH_QUARTER_W] +
      high_term[NOISE_HIGH_W-1:HIGH_QUARTER_W] + HIGH_UPPER_W'(1);
  assign noise_high_next = term_first_high_q ? high_term : {
    (high_quarter[HIGH_QUARTER_W] ? high_upper_carry1 : high_upper_carry0),
    high_quarter[HIGH_QUARTER_W-1:0]
  };

  always_ff @(posedge clk) begin
    if (term_valid_q) begin
      second_q      <= second_next;
      noise_low_q   <= noise_low_sum[NOISE_LOW_W-1:0];
      noise_high_q  <= noise_high_next;
      noise_carry_q <= noise_low_sum[NOISE_LOW_W];
    end
  end

  // ==========================================================================
  // Bin result
  // ==========================================================================

  logic   [             2:0] finish_step_q;
  logic                      closing_final_q;
  power_t                    closing_second_q;
  logic   [ NOISE_LOW_W-1:0] closing_low_q;
  logic   [NOISE_HIGH_W-1:0] closing_high_q;
  logic                      closing_carry_q;
  power_t                    noise_floor_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      finish_step_q <= '0;
    end else begin
      finish_step_q <= {finish_step_q[1:0], term_valid_q && term_last_q};
    end
  end

  always_ff @(posedge clk) begin
    if (term_valid_q && term_last_q) begin
      closing_final_q  <= term_final_q;
      closing_second_q <= second_next;
      closing_low_q    <= noise_low_sum[NOISE_LOW_W-1:0];
      closing_high_q   <= noise_high_next;
      closing_carry_q  <= noise_low_sum[NOISE_LOW_W];
    end else if (finish_step_q[0]) begin
      closing_high_q  <= closing_high_q + NOISE_HIGH_W'(closing_carry_q);
      closing_carry_q <= 1'b0;
    end
  end

  // Mean of the N terms, a shift by log2 N
  logic [NOISE_W-1:0] noise_mean;

  assign noise_mean = {closing_high_q, closing_low_q} >> size_log2_q;

  always_ff @(posedge clk) begin
    if (finish_step_q[1]) begin
      noise_floor_q <= (|noise_mean[NOISE_W-1:POWER_W]) ? '1 : noise_mean[POWER_W-1:0];
    end
  end

  acq_bin_result_t result;
  acq_bin_result_t result_q;
  logic            result_final_q;

  always_comb begin
    result             = '0;
    result.bin         = closing_target_q.bin;
    result.code_phase  = closing_target_q.code_phase;
    result.peak        = closing_target_q.value;
    result.second_peak = closing_second_q;
    result.noise_floor = noise_floor_q;
    result.exponent    = closing_target_q.exponent;
    result.saturated   = closing_target_q.saturated;
  end

  // The exponent difference to the best bin so far is taken with the
  // result, a cycle ahead of the shift. The best bin changes only three
  // cycles after a result, and results are at least N / 2 cycles apart.
  localparam int DIFFERENCE_W = ACQ_EXP_W + 1;
  localparam logic [DIFFERENCE_W-1:0] SHIFT_LIMIT = DIFFERENCE_W'(POWER_W);

  acq_bin_result_t                    best_q;
  logic            [DIFFERENCE_W-1:0] up;
  logic            [DIFFERENCE_W-1:0] down;
  logic                               shift_challenger_q;
  logic            [DIFFERENCE_W-1:0] shift_amount_q;

  assign up   = {1'b0, result.exponent} - {1'b0, best_q.exponent};
  assign down = {1'b0, best_q.exponent} - {1'b0, result.exponent};

  always_ff @(posedge clk) begin
    if (finish_step_q[2]) begin
      result_q           <= result;
      result_final_q     <= closing_final_q;
      shift_challenger_q <= !up[DIFFERENCE_W-1];
      if (!up[DIFFERENCE_W-1]) begin
        shift_amount_q <= (up > SHIFT_LIMIT) ? SHIFT_LIMIT : up;
      end else begin
        shift_amount_q <= (down > SHIFT_LIMIT) ? SHIFT_LIMIT : down;
      end
    end
  end

  // Result queue
  // The search stream limits the bins in flight, so a finished result always
  // finds room here.
  logic                                  results_rst_n;
  // Only the checker reads the room, and the count is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  result_room;
  logic [$clog2(RESULT_DEPTH + 1) - 1:0] results_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign results_rst_n = rst_n && !clear;

  kg_fifo #(
      .WIDTH($bits(acq_bin_result_t)),
      .DEPTH(RESULT_DEPTH)
  ) u_results (
      .clk     (clk),
      .rst_n   (results_rst_n),
      .wr_valid(finish_step_q[2]),
      .wr_ready(result_room),
      .wr_data (result),
      .rd_valid(bin_valid),
      .rd_ready(bin_ready),
      .rd_data (bin_result),
      .count   (results_count)
  );

  // ==========================================================================
  // Best bin
  // ==========================================================================

  // Values on the common scale are compared exactly. The one with the
  // larger exponent is shifted up, and a shift of 32 already beats any
  // nonzero 32-bit value.
  localparam int WIDE_W = 2 * POWER_W;

  logic [       2:0] compare_step_q;
  logic [WIDE_W-1:0] challenger_q;
  logic [WIDE_W-1:0] holder_q;
  logic              high_greater_q;
  logic              high_equal_q;
  logic              low_greater_q;
  logic              wins;
  logic              best_valid_q;
  logic              any_saturated_q;
  logic              summary_due_q;
  logic              summary_held_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      compare_step_q <= '0;
    end else begin
      compare_step_q <= {compare_step_q[1:0], finish_step_q[2]};
    end
  end

  always_ff @(posedge clk) begin
    if (compare_step_q[0]) begin
      if (shift_challenger_q) begin
        challenger_q <= WIDE_W'(result_q.peak) << shift_amount_q;
        holder_q     <= WIDE_W'(best_q.peak);
      end else begin
        challenger_q <= WIDE_W'(result_q.peak);
        holder_q     <= WIDE_W'(best_q.peak) << shift_amount_q;
      end
    end
    if (compare_step_q[1]) begin
      high_greater_q <= challenger_q[WIDE_W-1:POWER_W] > holder_q[WIDE_W-1:POWER_W];
      high_equal_q   <= challenger_q[WIDE_W-1:POWER_W] == holder_q[WIDE_W-1:POWER_W];
      low_greater_q  <= challenger_q[POWER_W-1:0] > holder_q[POWER_W-1:0];
    end
  end

  assign wins = !best_valid_q || high_greater_q || (high_equal_q && low_greater_q);

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      best_valid_q    <= 1'b0;
      any_saturated_q <= 1'b0;
      summary_due_q   <= 1'b0;
      summary_held_q  <= 1'b0;
    end else begin
      if (compare_step_q[2]) begin
        best_valid_q    <= 1'b1;
        any_saturated_q <= any_saturated_q || result_q.saturated;
        summary_due_q   <= result_final_q;
      end
      if (summary_due_q && !bin_valid) begin
        summary_due_q  <= 1'b0;
        summary_held_q <= 1'b1;
      end else if (summary_ready) begin
        summary_held_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (compare_step_q[2] && wins) begin
      best_q <= result_q;
    end
  end

  always_comb begin
    summary           = best_q;
    summary.saturated = any_saturated_q;
  end

  assign summary_valid = summary_held_q;

endmodule
