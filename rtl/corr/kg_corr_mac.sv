// ============================================================================
// kg_corr_mac.sv : carrier wipe-off, tap products and accumulators
// ============================================================================

module kg_corr_mac
  import kg_pkg::*;
  import kg_corr_pkg::*;
#(
    parameter int NUM_LANES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                       wipe_valid,
    input pass_t                      wipe_pass,
    input logic  [NUM_LANES-1:0]      wipe_enable,
    input logic  [NUM_LANES-1:0][5:0] wipe_carrier_index,

    input logic [NUM_LANES-1:0][TAPS-1:0][REPLICA_W-1:0] replica,

    input logic [SLOTS-1:0][TAPS-1:0][1:0][ACC_W-1:0] initial_accumulators,

    output logic                             final_valid,
    output pass_t                            final_pass,
    output logic  [TAPS-1:0][1:0][ACC_W-1:0] accumulators,

    // Stage I
    output logic                             early_valid,
    output pass_t                            early_pass,
    output logic  [TAPS-1:0][1:0][ACC_W-1:0] early_accumulators
);

  localparam int GROUPS_PER_WORD = LANES_PER_WORD / NUM_LANES;
  localparam int PRODUCT_W = 10;  // 4-bit sample times 6-bit table entry
  localparam int WIPED_W = 11;
  localparam int TAP_W = 13;  // times at most 4
  localparam int QUAD = (NUM_LANES < 4) ? NUM_LANES : 4;
  localparam int QUADS = NUM_LANES / QUAD;
  localparam int QUAD_W = TAP_W + 2;
  localparam int SUM_W = QUAD_W + 1;

  typedef logic signed [CODE_W-1:0] sample_t;

  // ==========================================================================
  // Stage D: table and samples
  // ==========================================================================

  logic                             d_valid_q;
  pass_t                            d_pass_q;
  logic        [NUM_LANES-1:0]      d_enable_q;
  logic signed [NUM_LANES-1:0][5:0] d_cosine_q;
  logic signed [NUM_LANES-1:0][5:0] d_sine_q;
  sample_t     [NUM_LANES-1:0]      d_i_q;
  sample_t     [NUM_LANES-1:0]      d_q_q;
  logic signed [NUM_LANES-1:0][5:0] cosine;
  logic signed [NUM_LANES-1:0][5:0] sine;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : gen_trig
    kg_corr_trig trig (
        .index (wipe_carrier_index[lane]),
        .cosine(cosine[lane]),
        .sine  (sine[lane])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= wipe_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wipe_valid) begin
      d_pass_q   <= wipe_pass;
      d_enable_q <= wipe_enable;
      d_cosine_q <= cosine;
      d_sine_q   <= sine;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int position;
        position = (GROUPS_PER_WORD > 1) ? (int'(wipe_pass.group) * NUM_LANES + lane) : lane;
        d_i_q[lane] <= wipe_pass.word[8*position+:CODE_W];
        d_q_q[lane] <= wipe_pass.word[8*position+CODE_W+:CODE_W];
      end
    end
  end

  // ==========================================================================
  // Stage E: products
  // ==========================================================================

  logic                                       e_valid_q;
  pass_t                                      e_pass_q;
  logic        [NUM_LANES-1:0]                e_enable_q;
  logic signed [NUM_LANES-1:0][PRODUCT_W-1:0] e_i_cosine_q;
  logic signed [NUM_LANES-1:0][PRODUCT_W-1:0] e_q_sine_q;
  logic signed [NUM_LANES-1:0][PRODUCT_W-1:0] e_q_cosine_q;
  logic signed [NUM_LANES-1:0][PRODUCT_W-1:0] e_i_sine_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      e_valid_q <= 1'b0;
    end else begin
      e_valid_q <= d_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (d_valid_q) begin
      e_pass_q   <= d_pass_q;
      e_enable_q <= d_enable_q;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        e_i_cosine_q[lane] <= PRODUCT_W'(d_i_q[lane] * $signed(d_cosine_q[lane]));
        e_q_sine_q[lane]   <= PRODUCT_W'(d_q_q[lane] * $signed(d_sine_q[lane]));
        e_q_cosine_q[lane] <= PRODUCT_W'(d_q_q[lane] * $signed(d_cosine_q[lane]));
        e_i_sine_q[lane]   <= PRODUCT_W'(d_i_q[lane] * $signed(d_sine_q[lane]));
      end
    end
  end

  // ==========================================================================
  // Stage F: wiped samples
  // ==========================================================================

  logic                                     f_valid_q;
  pass_t                                    f_pass_q;
  logic signed [NUM_LANES-1:0][WIPED_W-1:0] f_wiped_i_q;
  logic signed [NUM_LANES-1:0][WIPED_W-1:0] f_wiped_q_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      f_valid_q <= 1'b0;
    end else begin
      f_valid_q <= e_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (e_valid_q) begin
      f_pass_q <= e_pass_q;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (e_enable_q[lane]) begin
          f_wiped_i_q[lane] <= WIPED_W'($signed(
              e_i_cosine_q[lane]
          )) + WIPED_W'($signed(
              e_q_sine_q[lane]
          ));
          f_wiped_q_q[lane] <= WIPED_W'($signed(
              e_q_cosine_q[lane]
          )) - WIPED_W'($signed(
              e_i_sine_q[lane]
          ));
        end else begin
          f_wiped_i_q[lane] <= '0;
          f_wiped_q_q[lane] <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Stage W: wait for the replica codes
  // ==========================================================================

  logic                                     w_valid_q;
  pass_t                                    w_pass_q;
  logic signed [NUM_LANES-1:0][WIPED_W-1:0] w_wiped_i_q;
  logic signed [NUM_LANES-1:0][WIPED_W-1:0] w_wiped_q_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      w_valid_q <= 1'b0;
    end else begin
      w_valid_q <= f_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (f_valid_q) begin
      w_pass_q    <= f_pass_q;
      w_wiped_i_q <= f_wiped_i_q;
      w_wiped_q_q <= f_wiped_q_q;
    end
  end

  // ==========================================================================
  // Stage G: tap products by shift and sign
  // ==========================================================================

  logic                                                  g_valid_q;
  pass_t                                                 g_pass_q;
  logic signed [TAPS-1:0][1:0][NUM_LANES-1:0][TAP_W-1:0] g_tap_q;

  function automatic logic signed [TAP_W-1:0] tap_product(input logic signed [WIPED_W-1:0] wiped,
                                                          input logic [REPLICA_W-1:0] code);
    logic signed [TAP_W-1:0] shifted;
    shifted = TAP_W'(wiped) <<< code[1:0];
    if (code[3]) begin
      return '0;
    end
    return code[2] ? -shifted : shifted;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      g_valid_q <= 1'b0;
    end else begin
      g_valid_q <= w_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (w_valid_q) begin
      g_pass_q <= w_pass_q;
      for (int tap = 0; tap < TAPS; tap++) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          g_tap_q[tap][0][lane] <= tap_product($signed(w_wiped_i_q[lane]), replica[lane][tap]);
          g_tap_q[tap][1][lane] <= tap_product($signed(w_wiped_q_q[lane]), replica[lane][tap]);
        end
      end
    end
  end

  // ==========================================================================
  // Stages H and I: adder trees
  // ==========================================================================

  logic                                               h_valid_q;
  pass_t                                              h_pass_q;
  logic signed [TAPS-1:0][1:0][QUADS-1:0][QUAD_W-1:0] h_sum_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      h_valid_q <= 1'b0;
    end else begin
      h_valid_q <= g_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (g_valid_q) begin
      h_pass_q <= g_pass_q;
      for (int tap = 0; tap < TAPS; tap++) begin
        for (int part = 0; part < 2; part++) begin
          for (int quad = 0; quad < QUADS; quad++) begin
            logic signed [QUAD_W-1:0] sum;
            sum = '0;
            for (int lane = 0; lane < QUAD; lane++) begin
              sum = sum + QUAD_W'($signed(g_tap_q[tap][part][quad*QUAD+lane]));
            end
            h_sum_q[tap][part][quad] <= sum;
          end
        end
      end
    end
  end

  logic                                   i_valid_q;
  pass_t                                  i_pass_q;
  logic signed [TAPS-1:0][1:0][SUM_W-1:0] i_sum_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      i_valid_q <= 1'b0;
    end else begin
      i_valid_q <= h_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (h_valid_q) begin
      i_pass_q <= h_pass_q;
      for (int tap = 0; tap < TAPS; tap++) begin
        for (int part = 0; part < 2; part++) begin
          logic signed [SUM_W-1:0] sum;
          sum = '0;
          for (int quad = 0; quad < QUADS; quad++) begin
            sum = sum + SUM_W'($signed(h_sum_q[tap][part][quad]));
          end
          i_sum_q[tap][part] <= sum;
        end
      end
    end
  end

  // ==========================================================================
  // Stages J and K: accumulators
  // ==========================================================================

  // The accumulators are carry-split. Stage J adds the lower halves and
  // stage K the upper halves with the carry. At stage K the upper halves and
  // the lower halves saved at stage J hold the sum of every pass ahead of the
  // one in stage K, which is what a write-back at that pass reads. The next
  // upper halves with the lower halves give the same sums one stage earlier,
  // for the pass in stage I, which is where the records are taken. A lane
  // pass that opens an epoch adds to cleared accumulators.
  localparam int LOW_W = ACC_W / 2;
  localparam int HIGH_W = ACC_W - LOW_W;

  if (SUM_W > LOW_W) begin : gen_sum_check
    $error("kg_corr_mac: a pass sum must fit the lower accumulator half");
  end

  logic  [TAPS-1:0][1:0][ LOW_W-1:0] low_q;
  logic  [TAPS-1:0][1:0][HIGH_W-1:0] high_q;
  logic  [TAPS-1:0][1:0][ LOW_W-1:0] k_low_q;
  logic  [TAPS-1:0][1:0]             k_carry_q;
  logic  [TAPS-1:0][1:0]             k_negative_q;
  logic                              k_valid_q;
  pass_t                             k_pass_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      k_valid_q <= 1'b0;
    end else begin
      k_valid_q <= i_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (i_valid_q) begin
      k_pass_q <= i_pass_q;
      k_low_q  <= low_q;
      for (int tap = 0; tap < TAPS; tap++) begin
        for (int part = 0; part < 2; part++) begin
          logic [LOW_W:0] low_sum;
          low_sum = {1'b0, (i_pass_q.epoch_start ? '0 : low_q[tap][part])} +
              {1'b0, LOW_W'(i_sum_q[tap][part])};
          k_carry_q[tap][part]    <= low_sum[LOW_W];
          k_negative_q[tap][part] <= i_sum_q[tap][part][SUM_W-1];
          case (i_pass_q.op)
            OP_LOAD: low_q[tap][part] <= initial_accumulators[i_pass_q.slot][tap][part][LOW_W-1:0];
            OP_BOUNDARY: low_q[tap][part] <= '0;
            OP_LANES: low_q[tap][part] <= low_sum[LOW_W-1:0];
            default: ;
          endcase
        end
      end
    end
  end

  logic [TAPS-1:0][1:0][HIGH_W-1:0] high_next;

  always_comb begin
    for (int tap = 0; tap < TAPS; tap++) begin
      for (int part = 0; part < 2; part++) begin
        logic [HIGH_W-1:0] loaded;
        loaded = initial_accumulators[k_pass_q.slot][tap][part][ACC_W-1:LOW_W];
        high_next[tap][part] = high_q[tap][part];
        if (k_valid_q) begin
          case (k_pass_q.op)
            OP_LOAD: high_next[tap][part] = loaded;
            OP_BOUNDARY: high_next[tap][part] = '0;
            OP_LANES: begin
              high_next[tap][part] = (k_pass_q.epoch_start ? '0 : high_q[tap][part]) +
                  (k_negative_q[tap][part] ? '1 : '0) + HIGH_W'(k_carry_q[tap][part]);
            end
            default: ;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    high_q <= high_next;
  end

  always_comb begin
    for (int tap = 0; tap < TAPS; tap++) begin
      for (int part = 0; part < 2; part++) begin
        accumulators[tap][part]       = {high_q[tap][part], k_low_q[tap][part]};
        early_accumulators[tap][part] = {high_next[tap][part], low_q[tap][part]};
      end
    end
  end

  assign final_valid = k_valid_q;
  assign final_pass  = k_pass_q;
  assign early_valid = i_valid_q;
  assign early_pass  = i_pass_q;

endmodule
