// ============================================================================
// kg_acq_doppler.sv : Doppler mixer of the search stream
// ============================================================================

module kg_acq_doppler
  import kg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic [NCO_W-1:0] frequency,

    kg_if_acq_frame.sink   samples,
    kg_if_acq_frame.source mixed
);

  localparam int HALF_W = NCO_W / 2;
  localparam int PHASE_W = 6;
  localparam int PRODUCT_W = CODE_W + TRIG_W;
  localparam int STAGES = 6;

  typedef logic [HALF_W-1:0] half_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [TRIG_W-1:0] trig_t;

  typedef struct packed {
    logic                       first;
    logic                       last;
    logic                       train;
    logic [ACQ_SIZE_W-1:0]      size_log2;
    logic [ACQ_FRAME_TAG_W-1:0] tag;
    logic [ACQ_EXP_W-1:0]       exponent;
    logic                       saturated;
  } frame_info_t;

  // ==========================================================================
  // Frame fields
  // ==========================================================================

  logic        [STAGES-1:0] valid_q;
  frame_info_t              info_q  [STAGES];
  frame_info_t              info_in;

  always_comb begin
    info_in           = '0;
    info_in.first     = samples.first;
    info_in.last      = samples.last;
    info_in.train     = samples.train;
    info_in.size_log2 = samples.size_log2;
    info_in.tag       = samples.tag;
    info_in.exponent  = samples.exponent;
    info_in.saturated = samples.saturated;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], samples.valid};
    end
  end

  always_ff @(posedge clk) begin
    info_q[0] <= info_in;
    for (int stage = 1; stage < STAGES; stage++) begin
      info_q[stage] <= info_q[stage-1];
    end
  end

  // ==========================================================================
  // Phase, carry-split
  // ==========================================================================

  // Cycle t of a frame carries samples 2t and 2t + 1, whose phases are
  // 2t f and 2t f + f. The low half leads the high half by one stage, and
  // each stage keeps the word of its own frame.
  logic  [  NCO_W-1:0] frequency_q;
  logic  [  NCO_W-1:0] frequency_low_stage_q;
  half_t               frequency_high_stage_q;
  half_t               low_q;
  logic                carry_q;
  half_t               high_q;
  logic                odd_carry_q;
  logic  [PHASE_W-1:0] even_index_q;
  logic  [PHASE_W-1:0] odd_index_q;

  always_ff @(posedge clk) begin
    if (samples.valid && samples.first) begin
      frequency_q <= frequency;
    end
  end

  always_ff @(posedge clk) begin
    if (samples.valid) begin
      if (samples.first) begin
        {carry_q, low_q}      <= '0;
        frequency_low_stage_q <= frequency;
      end else begin
        {carry_q, low_q}      <= {1'b0, low_q} + {1'b0, frequency_q[HALF_W-2:0], 1'b0};
        frequency_low_stage_q <= frequency_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      if (info_q[0].first) begin
        high_q <= '0;
      end else begin
        high_q <= high_q + frequency_low_stage_q[NCO_W-2:HALF_W-1] + half_t'(carry_q);
      end
      odd_carry_q <= 1'(({1'b0, low_q} + {1'b0, frequency_low_stage_q[HALF_W-1:0]}) >> HALF_W);
      frequency_high_stage_q <= frequency_low_stage_q[NCO_W-1:HALF_W];
    end
  end

  always_ff @(posedge clk) begin
    even_index_q <= high_q[HALF_W-1-:PHASE_W];
    odd_index_q  <= PHASE_W'((high_q + frequency_high_stage_q + half_t'(odd_carry_q)) >>
        (HALF_W - PHASE_W));
  end

  // ==========================================================================
  // Sine and cosine
  // ==========================================================================

  trig_t [1:0] cosine;
  trig_t [1:0] sine;
  trig_t [1:0] cosine_q;
  trig_t [1:0] sine_q;

  kg_dfe_trig #(
      .PHASE_W(PHASE_W)
  ) u_trig_even (
      .phase_index(even_index_q),
      .cosine     (cosine[0]),
      .sine       (sine[0])
  );

  kg_dfe_trig #(
      .PHASE_W(PHASE_W)
  ) u_trig_odd (
      .phase_index(odd_index_q),
      .cosine     (cosine[1]),
      .sine       (sine[1])
  );

  always_ff @(posedge clk) begin
    cosine_q <= cosine;
    sine_q   <= sine;
  end

  // ==========================================================================
  // Mixer, two stages
  // ==========================================================================

  // The input samples wait three cycles for their sine and cosine
  localparam int SAMPLE_DELAY = 4;

  cplx4_t [1:0] sample_in;
  cplx4_t [1:0] sample_q  [SAMPLE_DELAY];

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      sample_in[lane].i = samples.sample[lane].i[CODE_W-1:0];
      sample_in[lane].q = samples.sample[lane].q[CODE_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    sample_q[0] <= sample_in;
    for (int stage = 1; stage < SAMPLE_DELAY; stage++) begin
      sample_q[stage] <= sample_q[stage-1];
    end
  end

  // Products: i cos, q sin, q cos, i sin
  product_t [1:0][3:0] product_q;
  product_t [1:0] mixed_i_q;
  product_t [1:0] mixed_q_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      product_t level_i;
      product_t level_q;
      product_t trig_cos;
      product_t trig_sin;
      level_i  = product_t'(sample_q[SAMPLE_DELAY-1][lane].i);
      level_q  = product_t'(sample_q[SAMPLE_DELAY-1][lane].q);
      trig_cos = product_t'(cosine_q[lane]);
      trig_sin = product_t'(sine_q[lane]);
      product_q[lane][0] <= level_i * trig_cos;
      product_q[lane][1] <= level_q * trig_sin;
      product_q[lane][2] <= level_q * trig_cos;
      product_q[lane][3] <= level_i * trig_sin;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      mixed_i_q[lane] <= product_q[lane][0] + product_q[lane][1];
      mixed_q_q[lane] <= product_q[lane][2] - product_q[lane][3];
    end
  end

  // ==========================================================================
  // Output frame
  // ==========================================================================

  assign mixed.valid     = valid_q[STAGES-1];
  assign mixed.first     = info_q[STAGES-1].first;
  assign mixed.last      = info_q[STAGES-1].last;
  assign mixed.train     = info_q[STAGES-1].train;
  assign mixed.size_log2 = info_q[STAGES-1].size_log2;
  assign mixed.tag       = info_q[STAGES-1].tag;
  assign mixed.exponent  = info_q[STAGES-1].exponent;
  assign mixed.saturated = info_q[STAGES-1].saturated;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      mixed.sample[lane].i = ACQ_DATA_W'(mixed_i_q[lane]);
      mixed.sample[lane].q = ACQ_DATA_W'(mixed_q_q[lane]);
    end
  end

endmodule
