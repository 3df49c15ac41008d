// ============================================================================
// kg_dfe_mixer.sv : complex NCO mixer on one shared multiplier
// ============================================================================

module kg_dfe_mixer
  import kg_pkg::*;
#(
    parameter int PHASE_W = 6
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      in_valid,
    input  logic signed [    ADC_W:0] in_level_i,
    input  logic signed [    ADC_W:0] in_level_q,
    input  logic        [PHASE_W-1:0] phase_index,
    output logic                      out_valid,
    output logic signed [MIXER_W-1:0] out_i,
    output logic signed [MIXER_W-1:0] out_q
);

  localparam int LEVEL_W = ADC_W + 1;
  localparam int PARTIAL_W = TRIG_W + 3;
  localparam int SLOTS = 4;

  // ==========================================================================
  // Operand capture
  // ==========================================================================

  logic signed [ TRIG_W-1:0] cosine;
  logic signed [ TRIG_W-1:0] sine;
  logic signed [LEVEL_W-1:0] level_i_q;
  logic signed [LEVEL_W-1:0] level_q_q;
  logic signed [ TRIG_W-1:0] cosine_q;
  logic signed [ TRIG_W-1:0] sine_q;

  kg_dfe_trig #(
      .PHASE_W(PHASE_W)
  ) u_trig (
      .phase_index(phase_index),
      .cosine     (cosine),
      .sine       (sine)
  );

  always_ff @(posedge clk) begin
    if (in_valid) begin
      level_i_q <= in_level_i;
      level_q_q <= in_level_q;
      cosine_q  <= cosine;
      sine_q    <= sine;
    end
  end

  // ==========================================================================
  // Slot sequence
  // ==========================================================================

  // Slot order: i cos, q sin, q cos, i sin
  logic [SLOTS-1:0] slot_q;
  logic [SLOTS-1:0] partial_slot_q;
  logic [SLOTS-1:0] product_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      slot_q         <= '0;
      partial_slot_q <= '0;
      product_slot_q <= '0;
    end else begin
      slot_q         <= {slot_q[SLOTS-2:0], in_valid};
      partial_slot_q <= slot_q;
      product_slot_q <= partial_slot_q;
    end
  end

  logic signed [LEVEL_W-1:0] operand_level;
  logic signed [ TRIG_W-1:0] operand_trig;

  always_comb begin
    operand_level = (slot_q[0] || slot_q[3]) ? level_i_q : level_q_q;
    operand_trig  = (slot_q[0] || slot_q[2]) ? cosine_q : sine_q;
  end

  // ==========================================================================
  // Multiplier, two stages
  // ==========================================================================

  // The level splits into a signed upper part and an unsigned lower pair
  logic signed [PARTIAL_W-1:0] level_high;
  logic signed [PARTIAL_W-1:0] level_low;
  logic signed [PARTIAL_W-1:0] trig_wide;
  logic signed [PARTIAL_W-1:0] partial_high_q;
  logic signed [PARTIAL_W-1:0] partial_low_q;
  logic signed [  MIXER_W-1:0] product_q;

  assign level_high = PARTIAL_W'($signed(operand_level[LEVEL_W-1:2]));
  assign level_low  = PARTIAL_W'($signed({1'b0, operand_level[1:0]}));
  assign trig_wide  = PARTIAL_W'(operand_trig);

  always_ff @(posedge clk) begin
    partial_high_q <= level_high * trig_wide;
    partial_low_q  <= level_low * trig_wide;
    product_q      <= (MIXER_W'(partial_high_q) <<< 2) + MIXER_W'(partial_low_q);
  end

  // ==========================================================================
  // Accumulate
  // ==========================================================================

  logic signed [MIXER_W-1:0] held_q;
  logic                      out_valid_q;
  logic signed [MIXER_W-1:0] out_i_q;
  logic signed [MIXER_W-1:0] out_q_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= product_slot_q[3];
    end
  end

  always_ff @(posedge clk) begin
    if (product_slot_q[0] || product_slot_q[2]) begin
      held_q <= product_q;
    end
    if (product_slot_q[1]) begin
      out_i_q <= held_q + product_q;
    end
    if (product_slot_q[3]) begin
      out_q_q <= held_q - product_q;
    end
  end

  assign out_valid = out_valid_q;
  assign out_i     = out_i_q;
  assign out_q     = out_q_q;

endmodule
