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

  kg_loop_multiply #(
      .WIDTH  (16),
      .SPLIT_W(3)
  ) multiply_inst (
      .clk    (clk),
      .a      (multiplicand),
      .b      (multiplier),
      .product(product)
  );

  // The three terms are reduced to two rows by one full-adder level, and
  // the rows are added in 16-bit chunks, each for both carries in, with
  // the carries resolved the step after. 32 S4 is subtracted as its
  // complement plus one, which the empty bit 0 of the carry row takes.
  localparam int CHUNK_W = 16;
  localparam int CHUNKS = 64 / CHUNK_W;

  logic [29:0] low_square_q;
  logic [63:0] sum_q;
  logic [63:0] addend_q;
  logic [63:0] save_sum_q;
  logic [63:0] save_carry_q;
  logic [63:0] subtrahend;

  logic [CHUNKS-1:0][CHUNK_W:0] chunk_carry0_q;
  logic [CHUNKS-1:0][CHUNK_W:0] chunk_carry1_q;

  assign subtrahend = ~(64'(window_q.sum4) << 5);

  always_ff @(posedge clk) begin
    if (step_q[3]) begin
      low_square_q <= 30'(product);
    end
    if (step_q[4]) begin
      sum_q <= {1'b0, 32'(product), low_square_q, 1'b0};
    end
    if (step_q[5]) begin
      addend_q <= 64'(product) << 17;
    end
    if (step_q[6]) begin
      save_sum_q <= sum_q ^ addend_q ^ subtrahend;
      save_carry_q <= {
        (sum_q[62:0] & addend_q[62:0]) | (sum_q[62:0] & subtrahend[62:0]) |
            (addend_q[62:0] & subtrahend[62:0]),
        1'b1
      };
    end
    if (step_q[7]) begin
      for (int chunk = 0; chunk < CHUNKS; chunk++) begin
        chunk_carry0_q[chunk] <= {1'b0, save_sum_q[chunk*CHUNK_W+:CHUNK_W]} +
            {1'b0, save_carry_q[chunk*CHUNK_W+:CHUNK_W]};
        chunk_carry1_q[chunk] <= {1'b0, save_sum_q[chunk*CHUNK_W+:CHUNK_W]} +
            {1'b0, save_carry_q[chunk*CHUNK_W+:CHUNK_W]} + (CHUNK_W + 1)'(1);
      end
    end
  end

  logic [63:0] difference;

  always_comb begin
    logic carry;
    carry = 1'b0;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      difference[chunk*CHUNK_W+:CHUNK_W] = carry ? chunk_carry1_q[chunk][CHUNK_W-1:0] :
          chunk_carry0_q[chunk][CHUNK_W-1:0];
      carry = carry ? chunk_carry1_q[chunk][CHUNK_W] : chunk_carry0_q[chunk][CHUNK_W];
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

  // widened - trial as a carry-select sum with the complement. The carry
  // out is set when the trial fits. The keep attributes stop synthesis from
  // folding the two upper sums back into one carry chain.
  localparam int TRIAL_LOW_W = 17;
  localparam int TRIAL_HIGH_W = REMAINDER_W - TRIAL_LOW_W;

  logic [REMAINDER_W-1:0] trial_inverse;
  logic [REMAINDER_W-3:0] trial_difference;
  logic                   trial_fits;

  (* keep *)logic [  TRIAL_LOW_W:0] trial_low;
  (* keep *)logic [ TRIAL_HIGH_W:0] trial_high_carry0;
  (* keep *)logic [ TRIAL_HIGH_W:0] trial_high_carry1;

  assign trial_inverse = ~trial;
  assign trial_low = {1'b0, widened[TRIAL_LOW_W-1:0]} + {1'b0, trial_inverse[TRIAL_LOW_W-1:0]} +
      (TRIAL_LOW_W + 1)'(1);
  assign trial_high_carry0 = {1'b0, widened[REMAINDER_W-1:TRIAL_LOW_W]} +
      {1'b0, trial_inverse[REMAINDER_W-1:TRIAL_LOW_W]};
  assign trial_high_carry1 = {1'b0, widened[REMAINDER_W-1:TRIAL_LOW_W]} +
      {1'b0, trial_inverse[REMAINDER_W-1:TRIAL_LOW_W]} + (TRIAL_HIGH_W + 1)'(1);
  assign trial_difference = (REMAINDER_W - 2)'({
    trial_low[TRIAL_LOW_W] ? trial_high_carry1[TRIAL_HIGH_W-1:0] :
        trial_high_carry0[TRIAL_HIGH_W-1:0],
    trial_low[TRIAL_LOW_W-1:0]
  });
  assign trial_fits = trial_low[TRIAL_LOW_W] ? trial_high_carry1[TRIAL_HIGH_W] :
      trial_high_carry0[TRIAL_HIGH_W];

  always_comb begin
    root_stepping = 1'b0;
    for (int step = ROOT_STEP_FIRST; step < ROOT_STEP_FIRST + ROOTS; step++) begin
      root_stepping = root_stepping || step_q[step];
    end
  end

  always_ff @(posedge clk) begin
    if (step_q[ROOT_STEP_FIRST-1]) begin
      positive_q  <= !difference[63] && difference != '0;
      radicand_q  <= RADICAND_W'(difference);
      remainder_q <= '0;
      root_q      <= '0;
    end else if (root_stepping) begin
      radicand_q <= radicand_q << 2;
      if (trial_fits) begin
        remainder_q <= trial_difference;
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

  // The six bits below the leading one are picked beside the bit length,
  // each by a fixed shift, so no shifter waits on the length.
  function automatic logic [5:0] log_fraction(input logic [SUM2_W-1:0] value);
    logic [5:0] fraction;
    fraction = '0;
    for (int top = 0; top < SUM2_W; top++) begin
      if (value[top]) begin
        fraction = (top >= 6) ? 6'(64'(value) >> (top - 6)) : 6'(64'(value) << (6 - top));
      end
    end
    return fraction;
  endfunction

  function automatic logic [LOG_W-1:0] log256(input logic [6:0] length, input logic [5:0] fraction);
    logic [5:0] top;
    top = 6'(length - 1'b1);
    return {2'b00, top, 8'd0} + LOG_W'(LOG_TABLE[fraction]);
  endfunction

  logic              log_positive_q;
  logic [SUM2_W-1:0] root_value_q;
  localparam int NOISE_LOW_W = 15;
  localparam int NOISE_HIGH_W = SUM2_W - NOISE_LOW_W;

  logic        [   NOISE_LOW_W:0] noise_even_low_q;
  logic        [   NOISE_LOW_W:0] noise_odd_low_q;
  logic        [NOISE_HIGH_W-1:0] noise_high_q;
  logic        [      SUM2_W-1:0] noise_even;
  logic        [      SUM2_W-1:0] noise_odd;
  logic        [      SUM2_W-1:0] root_inverse;
  logic        [      SUM2_W-1:0] noise_q;
  logic        [      SUM2_W-1:0] root_upper;
  logic        [             6:0] root_length_q;
  logic        [             6:0] noise_length_q;
  logic        [             6:0] count_length_q;
  logic        [             5:0] root_fraction_q;
  logic        [             5:0] noise_fraction_q;
  logic        [             5:0] count_fraction_q;
  logic        [       LOG_W-1:0] root_log_q;
  logic        [       LOG_W-1:0] noise_log_q;
  logic        [       LOG_W-1:0] count_log_q;
  logic signed [       LOG_W+1:0] estimate_log_q;
  logic signed [      LOG_W+11:0] scaled_high_q;
  logic signed [      LOG_W+11:0] scaled_low_q;
  logic signed [      LOG_W+11:0] scaled_sum;
  logic signed [            11:0] decibel;
  logic        [             7:0] cn0_q;

  assign scaled_sum = scaled_high_q + scaled_low_q;
  assign root_upper = SUM2_W'({root_q[ROOTS-2:0], 1'b0});
  assign root_inverse = ~root_upper;

  // S2 - r, in halves whose carries are taken as the root's last bit
  // picks one
  assign noise_even = {
    noise_high_q + NOISE_HIGH_W'(noise_even_low_q[NOISE_LOW_W]), noise_even_low_q[NOISE_LOW_W-1:0]
  };
  assign noise_odd = {
    noise_high_q + NOISE_HIGH_W'(noise_odd_low_q[NOISE_LOW_W]), noise_odd_low_q[NOISE_LOW_W-1:0]
  };

  always_ff @(posedge clk) begin
    // S2 - r is formed beside the last root step for both values of the
    // root's last bit, which then picks one.
    if (step_q[LOG_STEP-1]) begin
      noise_even_low_q <= {1'b0, root_window_q.sum2[NOISE_LOW_W-1:0]} +
          {1'b0, root_inverse[NOISE_LOW_W-1:0]} + (NOISE_LOW_W + 1)'(1);
      noise_odd_low_q <= {1'b0, root_window_q.sum2[NOISE_LOW_W-1:0]} +
          {1'b0, root_inverse[NOISE_LOW_W-1:0]};
      noise_high_q <= root_window_q.sum2[SUM2_W-1:NOISE_LOW_W] + root_inverse[SUM2_W-1:NOISE_LOW_W];
    end
    if (step_q[LOG_STEP]) begin
      log_positive_q <= positive_q;
      root_value_q   <= SUM2_W'(root_q);
      noise_q        <= root_q[0] ? noise_odd : noise_even;
    end
    if (step_q[LOG_STEP+1]) begin
      root_length_q    <= bit_length(64'(root_value_q));
      noise_length_q   <= bit_length(64'(noise_q));
      count_length_q   <= bit_length(64'(log_window_q.sample_count));
      root_fraction_q  <= log_fraction(root_value_q);
      noise_fraction_q <= log_fraction(noise_q);
      count_fraction_q <= log_fraction(SUM2_W'(log_window_q.sample_count));
    end
    if (step_q[LOG_STEP+2]) begin
      root_log_q  <= log256(root_length_q, root_fraction_q);
      noise_log_q <= log256(noise_length_q, noise_fraction_q);
      count_log_q <= log256(count_length_q, count_fraction_q);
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
