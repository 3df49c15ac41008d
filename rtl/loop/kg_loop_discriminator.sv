// ============================================================================
// kg_loop_discriminator.sv : tap vectoring and early-minus-late division
// ============================================================================

module kg_loop_discriminator
  import kg_pkg::*;
  import kg_loop_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                            start,
    input logic [TAPS-1:0][1:0][ACC_W-1:0] sums,

    output logic signed [    PHASE_W-1:0] phase,
    output logic        [MAGNITUDE_W-1:0] magnitude_prompt,
    output logic        [MAGNITUDE_W-1:0] magnitude_very_early,
    output logic        [MAGNITUDE_W-1:0] magnitude_very_late,
    output logic signed [           15:0] early_late
);

  localparam int VECTORS = 5;

  typedef struct packed {
    cordic_tag_e             tag;
    logic signed [ACC_W-1:0] i;
    logic signed [ACC_W-1:0] q;
  } vector_t;

  // ==========================================================================
  // Vector issue
  // ==========================================================================

  vector_t [VECTORS-1:0] queue_q;
  logic    [VECTORS-1:0] queue_valid_q;

  function automatic vector_t vector(input cordic_tag_e tag, input tap_e tap,
                                     input logic [TAPS-1:0][1:0][ACC_W-1:0] all);
    vector_t result;
    result.tag = tag;
    result.i   = all[tap][0];
    result.q   = all[tap][1];
    return result;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_valid_q <= '0;
    end else if (start) begin
      queue_valid_q <= '1;
    end else begin
      queue_valid_q <= queue_valid_q >> 1;
    end
  end

  // The queue follows the sums at the port while it has nothing left to
  // issue, so that start does not steer its load.
  always_ff @(posedge clk) begin
    if (queue_valid_q[VECTORS-1:1] == '0) begin
      queue_q[0] <= vector(VECTOR_P, TAP_P, sums);
      queue_q[1] <= vector(VECTOR_VE, TAP_VE, sums);
      queue_q[2] <= vector(VECTOR_E, TAP_E, sums);
      queue_q[3] <= vector(VECTOR_L, TAP_L, sums);
      queue_q[4] <= vector(VECTOR_VL, TAP_VL, sums);
    end else begin
      queue_q <= queue_q >> $bits(vector_t);
    end
  end

  // ==========================================================================
  // CORDIC
  // ==========================================================================

  logic                          divide_valid_q;
  logic signed [   CORDIC_W-1:0] divide_x_q;
  logic signed [   CORDIC_W-1:0] divide_y_q;
  logic                          cordic_valid;
  logic                          cordic_linear;
  cordic_tag_e                   cordic_tag;
  logic signed [   CORDIC_W-1:0] cordic_x;
  logic signed [   CORDIC_W-1:0] cordic_y;
  logic                          result_valid;
  cordic_tag_e                   result_tag;
  logic signed [    PHASE_W-1:0] result_phase;
  logic        [MAGNITUDE_W-1:0] result_magnitude;
  logic signed [           15:0] result_quotient;

  // A record's division enters at its cycle 28 and the next record's first
  // vector at cycle 33 at the earliest, so the two never meet.
  always_comb begin
    if (divide_valid_q) begin
      cordic_valid  = 1'b1;
      cordic_linear = 1'b1;
      cordic_tag    = DIVIDE;
      cordic_x      = divide_x_q;
      cordic_y      = divide_y_q;
    end else begin
      cordic_valid  = queue_valid_q[0];
      cordic_linear = 1'b0;
      cordic_tag    = queue_q[0].tag;
      cordic_x      = CORDIC_W'(queue_q[0].i);
      cordic_y      = CORDIC_W'(queue_q[0].q);
    end
  end

  kg_loop_cordic cordic_inst (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (cordic_valid),
      .in_linear    (cordic_linear),
      .in_tag       (cordic_tag),
      .in_x         (cordic_x),
      .in_y         (cordic_y),
      .out_valid    (result_valid),
      .out_tag      (result_tag),
      .out_phase    (result_phase),
      .out_magnitude(result_magnitude),
      .out_quotient (result_quotient)
  );

  // ==========================================================================
  // Results
  // ==========================================================================

  localparam int DIVIDE_LOW_W = 18;
  localparam int DIVIDE_HIGH_W = CORDIC_W - DIVIDE_LOW_W;

  logic [  MAGNITUDE_W-1:0] magnitude_early_q;
  logic                     divide_half_q;
  logic [   DIVIDE_LOW_W:0] sum_low_q;
  logic [   DIVIDE_LOW_W:0] difference_low_q;
  logic [DIVIDE_HIGH_W-1:0] sum_high_q;
  logic [DIVIDE_HIGH_W-1:0] difference_high_q;
  logic [     CORDIC_W-1:0] early_wide;
  logic [     CORDIC_W-1:0] late_wide;

  assign early_wide = CORDIC_W'(magnitude_early_q);
  assign late_wide  = CORDIC_W'(result_magnitude);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      divide_half_q  <= 1'b0;
      divide_valid_q <= 1'b0;
    end else begin
      divide_half_q  <= result_valid && result_tag == VECTOR_L;
      divide_valid_q <= divide_half_q;
    end
  end

  // E + L and E - L take two cycles, the low halves first. The top bit of
  // each low half is its carry or borrow.
  always_ff @(posedge clk) begin
    if (result_valid && result_tag == VECTOR_L) begin
      sum_low_q <= {1'b0, early_wide[DIVIDE_LOW_W-1:0]} + {1'b0, late_wide[DIVIDE_LOW_W-1:0]};
      difference_low_q  <= {1'b0, early_wide[DIVIDE_LOW_W-1:0]} - {1'b0, late_wide[DIVIDE_LOW_W-1:0]};
      sum_high_q <= early_wide[CORDIC_W-1:DIVIDE_LOW_W] + late_wide[CORDIC_W-1:DIVIDE_LOW_W];
      difference_high_q <= early_wide[CORDIC_W-1:DIVIDE_LOW_W] - late_wide[CORDIC_W-1:DIVIDE_LOW_W];
    end
    if (divide_half_q) begin
      divide_x_q <= {
        sum_high_q + DIVIDE_HIGH_W'(sum_low_q[DIVIDE_LOW_W]), sum_low_q[DIVIDE_LOW_W-1:0]
      };
      divide_y_q <= {
        difference_high_q - DIVIDE_HIGH_W'(difference_low_q[DIVIDE_LOW_W]),
        difference_low_q[DIVIDE_LOW_W-1:0]
      };
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid) begin
      case (result_tag)
        VECTOR_P: begin
          phase            <= result_phase;
          magnitude_prompt <= result_magnitude;
        end
        VECTOR_VE: magnitude_very_early <= result_magnitude;
        VECTOR_E:  magnitude_early_q <= result_magnitude;
        VECTOR_VL: magnitude_very_late <= result_magnitude;
        DIVIDE:    early_late <= result_quotient;
        default: begin
        end
      endcase
    end
  end

endmodule
