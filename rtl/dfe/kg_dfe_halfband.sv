// ============================================================================
// kg_dfe_halfband.sv : 11-tap half-band decimate-by-two stage
// ============================================================================

module kg_dfe_halfband
  import kg_pkg::*;
#(
    parameter int IN_W = MIXER_W
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic                    in_valid,
    input  logic                    phase_load,
    input  logic                    phase_due,
    input  logic signed [ IN_W-1:0] in_i,
    input  logic signed [ IN_W-1:0] in_q,
    output logic                    out_valid,
    output logic signed [DFE_W-1:0] out_i,
    output logic signed [DFE_W-1:0] out_q
);

  localparam int PAIR_W = IN_W + 1;
  localparam int SUM_W = IN_W + 11;
  localparam int SHIFTED_W = SUM_W - HB_SHIFT;
  localparam int CENTRE_TAP = HB_TAPS / 2;

  localparam logic signed [SUM_W-1:0] ROUNDING = SUM_W'(1) <<< (HB_SHIFT - 1);
  localparam logic signed [SHIFTED_W-1:0] OUT_MAX = SHIFTED_W'((1 << (DFE_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] OUT_MIN = -SHIFTED_W'(1 << (DFE_W - 1));

  // ==========================================================================
  // Delay lines
  // ==========================================================================

  // The lines take the clear one cycle late from a flop of their own, so the
  // reset and restart nets carry only the control bits. An input in that
  // cycle still enters behind zeros, and the lines are not read for an
  // output before then. The flop is kept apart from its twins in the other
  // stages by dont_touch.
  logic signed [IN_W-1:0] line_i_q     [HB_TAPS];
  logic signed [IN_W-1:0] line_q_q     [HB_TAPS];
  (* dont_touch = "true" *)
  logic                   line_clear_q;

  always_ff @(posedge clk) begin
    line_clear_q <= !rst_n || clear;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      line_i_q[0] <= in_i;
      line_q_q[0] <= in_q;
      for (int k = 1; k < HB_TAPS; k++) begin
        line_i_q[k] <= line_clear_q ? '0 : line_i_q[k-1];
        line_q_q[k] <= line_clear_q ? '0 : line_q_q[k-1];
      end
    end else if (line_clear_q) begin
      for (int k = 0; k < HB_TAPS; k++) begin
        line_i_q[k] <= '0;
        line_q_q[k] <= '0;
      end
    end
  end

  // ==========================================================================
  // Pass control
  // ==========================================================================

  // Every second input produces an output. Which one is loaded before the
  // first input of the timebase arrives.
  logic due_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      due_q <= 1'b0;
    end else if (phase_load) begin
      due_q <= phase_due;
    end else if (in_valid) begin
      due_q <= !due_q;
    end
  end

  // One datapath serves both components. The I line is read in the cycle
  // after the input and the Q line in the cycle after that.
  localparam int LAYERS = 6;

  logic              start_q;
  logic              second_q;
  logic [LAYERS-1:0] layer_valid_q;
  logic [LAYERS-1:0] layer_is_q_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      start_q       <= 1'b0;
      second_q      <= 1'b0;
      layer_valid_q <= '0;
      layer_is_q_q  <= '0;
    end else begin
      start_q       <= in_valid && due_q;
      second_q      <= start_q;
      layer_valid_q <= {layer_valid_q[LAYERS-2:0], start_q || second_q};
      layer_is_q_q  <= {layer_is_q_q[LAYERS-2:0], second_q};
    end
  end

  // ==========================================================================
  // Symmetric pairs
  // ==========================================================================

  // The selected taps are registered before the adders, because the I/Q
  // select fans out to every tap bit of the stage.
  logic signed [IN_W-1:0] tap_q[HB_TAPS];
  logic signed [PAIR_W-1:0] pair_outer_q;
  logic signed [PAIR_W-1:0] pair_middle_q;
  logic signed [PAIR_W-1:0] pair_inner_q;
  logic signed [IN_W-1:0] centre_q;

  always_ff @(posedge clk) begin
    for (int k = 0; k < HB_TAPS; k++) begin
      tap_q[k] <= second_q ? line_q_q[k] : line_i_q[k];
    end
  end

  always_ff @(posedge clk) begin
    pair_outer_q  <= PAIR_W'(tap_q[0]) + PAIR_W'(tap_q[HB_TAPS-1]);
    pair_middle_q <= PAIR_W'(tap_q[2]) + PAIR_W'(tap_q[HB_TAPS-3]);
    pair_inner_q  <= PAIR_W'(tap_q[4]) + PAIR_W'(tap_q[HB_TAPS-5]);
    centre_q      <= tap_q[CENTRE_TAP];
  end

  // ==========================================================================
  // Coefficients by shift and add
  // ==========================================================================

  logic signed [SUM_W-1:0] outer_wide;
  logic signed [SUM_W-1:0] middle_wide;
  logic signed [SUM_W-1:0] inner_wide;
  logic signed [SUM_W-1:0] centre_wide;

  assign outer_wide  = SUM_W'(pair_outer_q);
  assign middle_wide = SUM_W'(pair_middle_q);
  assign inner_wide  = SUM_W'(pair_inner_q);
  assign centre_wide = SUM_W'(centre_q);

  // Multiples 3, 24, 144, 6 and 256, with -25 taken as -24 and -1
  logic signed [SUM_W-1:0] outer_x3_q;
  logic signed [SUM_W-1:0] middle_x24_q;
  logic signed [SUM_W-1:0] inner_x144_q;
  logic signed [SUM_W-1:0] inner_x6_q;
  logic signed [SUM_W-1:0] centre_less_middle_q;

  always_ff @(posedge clk) begin
    outer_x3_q           <= (outer_wide <<< 1) + outer_wide;
    middle_x24_q         <= (middle_wide <<< 4) + (middle_wide <<< 3);
    inner_x144_q         <= (inner_wide <<< 7) + (inner_wide <<< 4);
    inner_x6_q           <= (inner_wide <<< 2) + (inner_wide <<< 1);
    centre_less_middle_q <= (centre_wide <<< 8) - middle_wide;
  end

  // ==========================================================================
  // Sum
  // ==========================================================================

  logic signed [SUM_W-1:0] outer_part_q;
  logic signed [SUM_W-1:0] inner_part_q;
  logic signed [SUM_W-1:0] centre_part_q;
  logic signed [SUM_W-1:0] total_q;

  always_ff @(posedge clk) begin
    outer_part_q  <= outer_x3_q - middle_x24_q;
    inner_part_q  <= inner_x144_q + inner_x6_q;
    centre_part_q <= centre_less_middle_q + ROUNDING;
    total_q       <= outer_part_q + inner_part_q + centre_part_q;
  end

  // ==========================================================================
  // Scale and saturate
  // ==========================================================================

  logic signed [SHIFTED_W-1:0] shifted;
  logic signed [    DFE_W-1:0] saturated;
  logic signed [    DFE_W-1:0] result_q;

  assign shifted = SHIFTED_W'(total_q >>> HB_SHIFT);

  always_comb begin
    if (shifted > OUT_MAX) begin
      saturated = DFE_W'(OUT_MAX);
    end else if (shifted < OUT_MIN) begin
      saturated = DFE_W'(OUT_MIN);
    end else begin
      saturated = DFE_W'(shifted);
    end
  end

  always_ff @(posedge clk) begin
    result_q <= saturated;
  end

  // ==========================================================================
  // Output pair
  // ==========================================================================

  logic                    out_valid_q;
  logic signed [DFE_W-1:0] out_i_q;
  logic signed [DFE_W-1:0] out_q_q;
  logic signed [DFE_W-1:0] held_i_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= layer_valid_q[LAYERS-1] && layer_is_q_q[LAYERS-1];
    end
  end

  always_ff @(posedge clk) begin
    if (layer_valid_q[LAYERS-1] && !layer_is_q_q[LAYERS-1]) begin
      held_i_q <= result_q;
    end
    if (layer_valid_q[LAYERS-1] && layer_is_q_q[LAYERS-1]) begin
      out_i_q <= held_i_q;
      out_q_q <= result_q;
    end
  end

  assign out_valid = out_valid_q;
  assign out_i     = out_i_q;
  assign out_q     = out_q_q;

endmodule
