// ============================================================================
// kg_acq_power.sv : squared magnitude of the inverse transform
// ============================================================================

module kg_acq_power
  import kg_pkg::*;
  import kg_acq_accum_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    kg_if_acq_frame.sink frame,

    output logic                        out_valid,
    output logic                        out_first,
    output logic                        out_last,
    output logic                        out_train,
    output logic        [ACQ_EXP_W-1:0] out_exponent,
    output logic                        out_saturated,
    output power_pair_t                 out_power
);

  localparam int STAGES = 3;
  localparam int HALF_W = ACQ_DATA_W / 2;
  localparam int HIGH_W = HALF_W + ACQ_DATA_W;
  localparam int LOW_W = HALF_W + 1 + ACQ_DATA_W;

  typedef struct packed {
    logic                 first;
    logic                 last;
    logic                 train;
    logic [ACQ_EXP_W-1:0] exponent;
    logic                 saturated;
  } frame_info_t;

  // ==========================================================================
  // Frame fields, three stages
  // ==========================================================================

  logic        [STAGES-1:0] valid_q;
  frame_info_t              info_q  [STAGES];
  frame_info_t              info_in;

  // The power of a point is its amplitude squared, so its exponent doubles
  always_comb begin
    info_in           = '0;
    info_in.first     = frame.first;
    info_in.last      = frame.last;
    info_in.train     = frame.train;
    info_in.exponent  = ACQ_EXP_W'({frame.exponent, 1'b0});
    info_in.saturated = frame.last && frame.saturated;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], frame.valid};
    end
  end

  always_ff @(posedge clk) begin
    info_q[0] <= info_in;
    for (int stage = 1; stage < STAGES; stage++) begin
      info_q[stage] <= info_q[stage-1];
    end
  end

  // ==========================================================================
  // Squares, two stages
  // ==========================================================================

  // Each component splits into a signed upper byte and an unsigned lower
  // byte, and the two partial products are added in the second stage.
  typedef logic signed [HIGH_W-1:0] high_t;
  typedef logic signed [LOW_W-1:0] low_t;

  high_t  [1:0][1:0] high_q;
  low_t   [1:0][1:0] low_q;
  power_t [1:0][1:0] square_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int part = 0; part < 2; part++) begin
        logic signed [ACQ_DATA_W-1:0] component;
        logic signed [    HALF_W-1:0] upper;
        logic signed [      HALF_W:0] lower;
        component = (part == 0) ? frame.sample[lane].i : frame.sample[lane].q;
        upper     = component[ACQ_DATA_W-1:HALF_W];
        lower     = $signed({1'b0, component[HALF_W-1:0]});
        high_q[lane][part] <= HIGH_W'(upper) * HIGH_W'(component);
        low_q[lane][part]  <= LOW_W'(lower) * LOW_W'(component);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int part = 0; part < 2; part++) begin
        square_q[lane][part] <= POWER_W'((32'(high_q[lane][part]) <<< HALF_W) +
            32'(low_q[lane][part]));
      end
    end
  end

  // ==========================================================================
  // Sum of squares
  // ==========================================================================

  power_pair_t power_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      power_q[lane] <= square_q[lane][0] + square_q[lane][1];
    end
  end

  assign out_valid     = valid_q[STAGES-1];
  assign out_first     = info_q[STAGES-1].first;
  assign out_last      = info_q[STAGES-1].last;
  assign out_train     = info_q[STAGES-1].train;
  assign out_exponent  = info_q[STAGES-1].exponent;
  assign out_saturated = info_q[STAGES-1].saturated;
  assign out_power     = power_q;

endmodule
