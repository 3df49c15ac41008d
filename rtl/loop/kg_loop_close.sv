// ============================================================================
// kg_loop_close.sv : C/N0 estimate at the close of a window
// ============================================================================

module kg_loop_close
  import kg_pkg::*;
  import kg_loop_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          start,
    input window_close_t window,

    output logic                 done,
    output logic [CHANNEL_W-1:0] channel,
    output logic [          7:0] cn0,
    output logic                 cn0_lock,
    output logic [          3:0] bandwidth
);

  localparam int ROOT_STEP_FIRST = 11;
  localparam int ROOTS = 29;
  localparam int RADICAND_W = 2 * ROOTS;
  localparam int REMAINDER_W = ROOTS + 4;
  localparam int HALF_W = 15;
  localparam int LOG_W = 16;
  localparam int LOG_STEP = ROOT_STEP_FIRST + ROOTS;
  localparam int STEPS = LOG_STEP + 9;

  logic [STEPS-1:0] step_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[STEPS-2:0], start};
    end
  end

  assign done = step_q[STEPS-1];

  // The square, the root and the logarithm each hold their own copy of the
  // window, because a later window can start before this one is done.
  window_close_t window_q;
  window_close_t root_window_q;
  window_close_t log_window_q;

  always_ff @(posedge clk) begin
    if (start) begin
      window_q <= window;
    end
    if (step_q[ROOT_STEP_FIRST-1]) begin
      root_window_q <= window_q;
    end
    if (step_q[ROOT_STEP_FIRST+ROOTS]) begin
      log_window_q <= root_window_q;
    end
  end

  // ==========================================================================
  // 2 S2^2 - 32 S4
  // ==========================================================================

  logic signed [        MUL_W-1:0] multiplicand;
  logic signed [        MUL_W-1:0] multiplier;
  logic signed [    PRODUCT_W-1:0] product;
  logic        [       HALF_W-1:0] low_half;
  logic        [SUM2_W-HALF_W-1:0] high_half;

  assign low_half  = window_q.sum2[HALF_W-1:0];
  assign high_half = window_q.sum2[SUM2_W-1:HALF_W];

  always_comb begin
    multiplicand = '0;
    multiplier   = '0;
    if (step_q[0]) begin
      multiplicand = MUL_W'(low_half);
      multiplier   = MUL_W'(low_half);
    end
    if (step_q[1]) begin
      multiplicand = MUL_W'(high_half);
      multiplier   = MUL_W'(high_half);
    end
    if (step_q[2]) begin
      multiplicand = MUL_W'(high_half);
      multiplier   = MUL_W'(low_half);
    end
  end

  kg_loop_multiply multiply_inst (
      .clk    (clk),
      .a      (multiplicand),
      .b      (multiplier),
      .product(product)
  );

  // Wide sums are added in two 32-bit halves on consecutive steps.
  logic [29:0] low_square_q;
  logic [63:0] sum_q;
  logic [63:0] addend_q;
  logic [32:0] low_q;
  logic        carry_in_q;

  // 32 S4 is subtracted as its complement plus one, carried in the low half.
  // The complement is taken as the addend is loaded, so that no select sits
  // in front of the adders.
  always_ff @(posedge clk) begin
    if (step_q[3]) begin
      low_square_q <= 30'(product);
    end
    if (step_q[4]) begin
      sum_q <= {1'b0, 32'(product), low_square_q, 1'b0};
    end
    if (step_q[5]) begin
      addend_q   <= 64'(product) << 17;
      carry_in_q <= 1'b0;
    end
    if (step_q[6] || step_q[8]) begin
      low_q <= {1'b0, sum_q[31:0]} + {1'b0, addend_q[31:0]} + 33'(carry_in_q);
    end
    if (step_q[7]) begin
      sum_q      <= {sum_q[63:32] + addend_q[63:32] + 32'(low_q[32]), low_q[31:0]};
      addend_q   <= ~(64'(window_q.sum4) << 5);
      carry_in_q <= 1'b1;
    end
    if (step_q[9]) begin
      sum_q <= {sum_q[63:32] + addend_q[63:32] + 32'(low_q[32]), low_q[31:0]};
    end
  end

  // ==========================================================================
  // Square root, two bits a step
  // ==========================================================================

  logic                   positive_q;
  logic [ RADICAND_W-1:0] radicand_q;
  logic [REMAINDER_W-3:0] remainder_q;
  logic [      ROOTS-1:0] root_q;
  logic [REMAINDER_W-1:0] widened;
  logic [REMAINDER_W-1:0] trial;
  logic                   root_stepping;

  assign widened = {remainder_q, radicand_q[RADICAND_W-1-:2]};
  assign trial   = REMAINDER_W'({root_q, 2'b01});

  always_comb begin
    root_stepping = 1'b0;
    for (int step = ROOT_STEP_FIRST; step < ROOT_STEP_FIRST + ROOTS; step++) begin
      root_stepping = root_stepping || step_q[step];
    end
  end

  always_ff @(posedge clk) begin
    if (step_q[ROOT_STEP_FIRST-1]) begin
      positive_q  <= !sum_q[63] && sum_q != '0;
      radicand_q  <= RADICAND_W'(sum_q);
      remainder_q <= '0;
      root_q      <= '0;
    end else if (root_stepping) begin
      radicand_q <= radicand_q << 2;
      if (widened >= trial) begin
        remainder_q <= (REMAINDER_W - 2)'(widened - trial);
        root_q      <= {root_q[ROOTS-2:0], 1'b1};
      end else begin
        remainder_q <= (REMAINDER_W - 2)'(widened);
        root_q      <= {root_q[ROOTS-2:0], 1'b0};
      end
    end
  end

  // ==========================================================================
  // Logarithms and dB-Hz
  // ==========================================================================

  function automatic logic [LOG_W-1:0] log256(input logic [SUM2_W-1:0] value,
                                              input logic [6:0] length);
    logic [5:0] top;
    logic [5:0] fraction;
    top      = 6'(length - 1'b1);
    fraction = (top >= 6) ? 6'(64'(value) >> (top - 6)) : 6'(64'(value) << (6 - top));
    return {2'b00, top, 8'd0} + LOG_W'(LOG_TABLE[fraction]);
  endfunction

  logic                     log_positive_q;
  logic        [SUM2_W-1:0] root_value_q;
  logic        [SUM2_W-1:0] noise_even_q;
  logic        [SUM2_W-1:0] noise_odd_q;
  logic        [SUM2_W-1:0] noise_q;
  logic        [SUM2_W-1:0] root_upper;
  logic        [       6:0] root_length_q;
  logic        [       6:0] noise_length_q;
  logic        [       6:0] count_length_q;
  logic        [ LOG_W-1:0] root_log_q;
  logic        [ LOG_W-1:0] noise_log_q;
  logic        [ LOG_W-1:0] count_log_q;
  logic signed [ LOG_W+1:0] estimate_log_q;
  logic signed [LOG_W+11:0] scaled_high_q;
  logic signed [LOG_W+11:0] scaled_low_q;
  logic signed [LOG_W+11:0] scaled_sum;
  logic signed [      11:0] decibel;
  logic        [       7:0] cn0_q;

  assign scaled_sum = scaled_high_q + scaled_low_q;
  assign root_upper = SUM2_W'({root_q[ROOTS-2:0], 1'b0});

  always_ff @(posedge clk) begin
    // S2 - r is formed beside the last root step for both values of the
    // root's last bit, which then picks one.
    if (step_q[LOG_STEP-1]) begin
      noise_even_q <= root_window_q.sum2 - root_upper;
      noise_odd_q  <= root_window_q.sum2 + ~root_upper;
    end
    if (step_q[LOG_STEP]) begin
      log_positive_q <= positive_q;
      root_value_q   <= SUM2_W'(root_q);
      noise_q        <= root_q[0] ? noise_odd_q : noise_even_q;
    end
    if (step_q[LOG_STEP+1]) begin
      root_length_q  <= bit_length(64'(root_value_q));
      noise_length_q <= bit_length(64'(noise_q));
      count_length_q <= bit_length(64'(log_window_q.sample_count));
    end
    if (step_q[LOG_STEP+2]) begin
      root_log_q  <= log256(root_value_q, root_length_q);
      noise_log_q <= log256(noise_q, noise_length_q);
      count_log_q <= log256(SUM2_W'(log_window_q.sample_count), count_length_q);
    end
    if (step_q[LOG_STEP+3]) begin
      estimate_log_q <= $signed({2'b00, root_log_q}) - $signed({2'b00, noise_log_q}) +
          $signed({5'b0, band_log(log_window_q.band)}) - $signed({2'b00, count_log_q});
    end

    // 771 C + 2^15, from 771 = 512 + 256 + 2 + 1
    if (step_q[LOG_STEP+4]) begin
      scaled_high_q <= ((LOG_W + 12)'(estimate_log_q) <<< 9) + ((LOG_W + 12)'(estimate_log_q) <<< 8);
      scaled_low_q  <= ((LOG_W + 12)'(estimate_log_q) <<< 1) + (LOG_W + 12)'(estimate_log_q) +
          (LOG_W + 12)'(32768);
    end
    if (step_q[LOG_STEP+5]) begin
      decibel <= scaled_sum[LOG_W+11:16];
    end
    if (step_q[LOG_STEP+6]) begin
      if (!log_positive_q || (noise_q != '0 && decibel < 0)) begin
        cn0_q <= '0;
      end else if (noise_q == '0 || decibel > 255) begin
        cn0_q <= 8'd255;
      end else begin
        cn0_q <= 8'(decibel);
      end
    end
    if (step_q[LOG_STEP+7]) begin
      cn0      <= cn0_q;
      cn0_lock <= cn0_q >= log_window_q.thresholds[31:24];
      if (cn0_q < log_window_q.thresholds[7:0]) begin
        bandwidth <= log_window_q.thresholds[19:16];
      end else if (cn0_q > log_window_q.thresholds[15:8]) begin
        bandwidth <= log_window_q.thresholds[23:20];
      end else begin
        bandwidth <= log_window_q.bandwidth;
      end
      channel <= log_window_q.channel;
    end
  end

endmodule
