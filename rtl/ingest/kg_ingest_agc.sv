// ============================================================================
// kg_ingest_agc.sv : gain loop from window outer-code counts
// ============================================================================

module kg_ingest_agc
  import kg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Settings
    input logic [ADC_PATHS-1:0]             loop_enable,
    input logic [ADC_PATHS-1:0][GAIN_W-1:0] manual,
    input logic [         15:0]             low,
    input logic [         15:0]             high,
    input logic [          3:0]             step,

    // Completed window
    input logic                    window_done,
    input logic [  HIST_COUNT_W:0] outer_l1,
    input logic [HIST_COUNT_W-1:0] outer_l5,
    input logic [             4:0] window_log2,

    // Gain words
    output logic [ADC_PATHS-1:0][GAIN_W-1:0] gain,

    // Crossing to the ADC clock
    input  logic                             refresh,
    output logic                             send_valid,
    input  logic                             send_ready,
    output logic [ADC_PATHS-1:0][GAIN_W-1:0] send_data
);

  localparam int PATH_L1 = 0;
  localparam int PATH_L5 = 1;
  localparam int FRACTION_W = 16;
  localparam int OUTER_W = HIST_COUNT_W + 1;
  localparam int SCALED_W = OUTER_W + FRACTION_W;
  localparam int SPLIT = SCALED_W / 2;
  localparam logic [GAIN_W-1:0] LOOP_RESET = GAIN_W'(128);

  // ==========================================================================
  // Scaling
  // ==========================================================================

  // o * 2^16 is set against threshold * n with n = 2^log2 samples per
  // converter, so both sides are shifts and no multiplier is needed.
  logic                               scaled_valid_q;
  logic [ADC_PATHS-1:0][SCALED_W-1:0] measured_q;
  logic [ADC_PATHS-1:0][SCALED_W-1:0] high_scaled_q;
  logic [ADC_PATHS-1:0][SCALED_W-1:0] low_scaled_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scaled_valid_q <= 1'b0;
    end else begin
      scaled_valid_q <= window_done;
    end
  end

  always_ff @(posedge clk) begin
    if (window_done) begin
      measured_q[PATH_L1]    <= SCALED_W'(outer_l1) << FRACTION_W;
      measured_q[PATH_L5]    <= SCALED_W'(outer_l5) << FRACTION_W;
      high_scaled_q[PATH_L1] <= SCALED_W'(high) << (window_log2 + 1'b1);
      high_scaled_q[PATH_L5] <= SCALED_W'(high) << window_log2;
      low_scaled_q[PATH_L1]  <= SCALED_W'(low) << (window_log2 + 1'b1);
      low_scaled_q[PATH_L5]  <= SCALED_W'(low) << window_log2;
    end
  end

  // ==========================================================================
  // Comparison
  // ==========================================================================

  // Each compare is split into halves over two stages
  logic                 compared_valid_q;
  logic [ADC_PATHS-1:0] high_upper_gt_q;
  logic [ADC_PATHS-1:0] high_upper_eq_q;
  logic [ADC_PATHS-1:0] high_lower_gt_q;
  logic [ADC_PATHS-1:0] low_upper_lt_q;
  logic [ADC_PATHS-1:0] low_upper_eq_q;
  logic [ADC_PATHS-1:0] low_lower_lt_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compared_valid_q <= 1'b0;
    end else begin
      compared_valid_q <= scaled_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int path = 0; path < ADC_PATHS; path++) begin
      high_upper_gt_q[path] <= measured_q[path][SCALED_W-1:SPLIT] > high_scaled_q[path][SCALED_W-1:SPLIT];
      high_upper_eq_q[path] <= measured_q[path][SCALED_W-1:SPLIT] == high_scaled_q[path][SCALED_W-1:SPLIT];
      high_lower_gt_q[path] <= measured_q[path][SPLIT-1:0] > high_scaled_q[path][SPLIT-1:0];
      low_upper_lt_q[path]  <= measured_q[path][SCALED_W-1:SPLIT] < low_scaled_q[path][SCALED_W-1:SPLIT];
      low_upper_eq_q[path]  <= measured_q[path][SCALED_W-1:SPLIT] == low_scaled_q[path][SCALED_W-1:SPLIT];
      low_lower_lt_q[path] <= measured_q[path][SPLIT-1:0] < low_scaled_q[path][SPLIT-1:0];
    end
  end

  // ==========================================================================
  // Loop
  // ==========================================================================

  logic [ADC_PATHS-1:0][GAIN_W-1:0] loop_gain_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loop_gain_q <= {ADC_PATHS{LOOP_RESET}};
    end else if (compared_valid_q) begin
      for (int path = 0; path < ADC_PATHS; path++) begin
        logic            too_many;
        logic            too_few;
        logic [GAIN_W:0] lowered;
        logic [GAIN_W:0] raised;

        too_many = high_upper_gt_q[path] || (high_upper_eq_q[path] && high_lower_gt_q[path]);
        too_few  = low_upper_lt_q[path] || (low_upper_eq_q[path] && low_lower_lt_q[path]);
        lowered  = {1'b0, loop_gain_q[path]} - (GAIN_W + 1)'(step);
        raised   = {1'b0, loop_gain_q[path]} + (GAIN_W + 1)'(step);

        if (loop_enable[path]) begin
          if (too_many) begin
            loop_gain_q[path] <= lowered[GAIN_W] ? '0 : lowered[GAIN_W-1:0];
          end else if (too_few) begin
            loop_gain_q[path] <= raised[GAIN_W] ? '1 : raised[GAIN_W-1:0];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain <= {ADC_PATHS{LOOP_RESET}};
    end else begin
      for (int path = 0; path < ADC_PATHS; path++) begin
        gain[path] <= loop_enable[path] ? loop_gain_q[path] : manual[path];
      end
    end
  end

  // ==========================================================================
  // Crossing
  // ==========================================================================

  // A changed word leaves at once. While the timebase is closed the words
  // are sent again after every transfer, because a closed timebase may mean
  // an ADC reset that has cleared the port, and a word taken just after that
  // reset began may have been lost.
  logic [ADC_PATHS-1:0][GAIN_W-1:0] sent_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_valid <= 1'b0;
      sent_q     <= '0;
    end else if (!send_valid) begin
      if (refresh || gain != sent_q) begin
        send_valid <= 1'b1;
        sent_q     <= gain;
      end
    end else if (send_ready) begin
      send_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!send_valid) begin
      send_data <= gain;
    end
  end

endmodule
