// ============================================================================
// kg_mitig_window.sv : window statistics of one band
// ============================================================================

module kg_mitig_window
  import kg_pkg::*;
#(
    parameter int POWER_W     = 32,
    parameter int SEQUENCE_W  = 16,
    parameter int FREQUENCY_W = 16
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic                                                       restart,
           kg_if_band_sample.sink                                      sample_in,
    input  logic                  [      POWER_W-1:0]                  window_power_in,
    input  logic                  [      SCALE_W-1:0]                  window_scale,
    input  logic                  [      NOTCHES-1:0][FREQUENCY_W-1:0] window_frequency,
    output logic                  [      POWER_W-1:0]                  power_in,
    output logic                  [      POWER_W-1:0]                  power_out,
    output logic                  [QUANT_COUNT_W-1:0]                  blank_count,
    output logic                  [      SCALE_W-1:0]                  scale,
    output logic                  [   SEQUENCE_W-1:0]                  window_sequence,
    output logic                  [      NOTCHES-1:0][FREQUENCY_W-1:0] notch_frequency,
    output logic                                                       window_done
);

  localparam int ENERGY_W = 2 * CODE_W;
  localparam int POWER_OUT_W = ENERGY_W + $clog2(WINDOW_SAMPLES) + 1;
  localparam int WINDOW_LOG2 = $clog2(WINDOW_SAMPLES);

  typedef logic signed [CODE_W-1:0] code_t;
  typedef logic [ENERGY_W-1:0] energy_t;

  function automatic energy_t square(input code_t code);
    square = energy_t'(code * code);
  endfunction

  // ==========================================================================
  // Running sums
  // ==========================================================================

  logic                        accept;
  logic                        window_last;
  energy_t                     square_i;
  energy_t                     square_q;
  logic    [  POWER_OUT_W-1:0] power_sum;
  logic    [  POWER_OUT_W-1:0] power_sum_next;
  logic    [QUANT_COUNT_W-1:0] blank_sum;
  logic    [QUANT_COUNT_W-1:0] blank_sum_next;

  assign accept = sample_in.valid && !restart;
  assign window_last = &sample_in.index[WINDOW_LOG2-1:0];
  assign square_i = square(sample_in.i);
  assign square_q = square(sample_in.q);
  assign power_sum_next = power_sum + POWER_OUT_W'(square_i) + POWER_OUT_W'(square_q);
  assign blank_sum_next = blank_sum + QUANT_COUNT_W'(sample_in.blanked);

  // The sums take the clear one cycle late from a flop of their own, so the
  // reset and restart nets stay small. The requantizer output is empty in
  // that cycle, so nothing is added before the sums are zero.
  (* dont_touch = "true" *)
  logic late_clear_q;

  always_ff @(posedge clk) begin
    late_clear_q <= !rst_n || restart;
  end

  always_ff @(posedge clk) begin
    if (late_clear_q) begin
      power_sum <= '0;
      blank_sum <= '0;
    end else if (accept) begin
      power_sum <= window_last ? '0 : power_sum_next;
      blank_sum <= window_last ? '0 : blank_sum_next;
    end
  end

  // ==========================================================================
  // Latched statistics
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      power_in        <= '0;
      power_out       <= '0;
      blank_count     <= '0;
      scale           <= '0;
      window_sequence <= '0;
      notch_frequency <= '0;
      window_done     <= 1'b0;
    end else begin
      window_done <= accept && window_last;
      if (accept && window_last) begin
        power_in        <= window_power_in;
        power_out       <= POWER_W'(power_sum_next);
        blank_count     <= blank_sum_next;
        scale           <= window_scale;
        window_sequence <= window_sequence + 1'b1;
        notch_frequency <= window_frequency;
      end
    end
  end

endmodule
