// ============================================================================
// kg_mitig_notch_checker.sv : assertions for kg_mitig_notch
// ============================================================================

module kg_mitig_notch_checker
  import kg_pkg::*;
#(
    parameter int FREQUENCY_W   = 16,
    parameter int SHIFT_W       = 4,
    parameter int STEPS         = 11,
    parameter int STEP_WINDOW   = 8,
    parameter int STEP_SETTINGS = 11
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 restart,
    input logic                                                 accept,
    input logic                  [    STEPS:1]                  step_q,
    input logic                                                 late_clear_q,
    input logic                                                 held_window_last,
    input logic                  [NOTCHES-1:0]                  enable_setting,
    input logic                  [SHIFT_W-1:0]                  shift_setting,
    input logic signed           [       26:0]                  amplitude_i     [NOTCHES],
    input logic signed           [       26:0]                  amplitude_q     [NOTCHES],
    input logic                  [       23:0]                  phase           [NOTCHES],
    input logic                  [       23:0]                  frequency       [NOTCHES],
    input logic signed           [       16:0]                  tone_i          [NOTCHES],
    input logic signed           [       16:0]                  tone_q          [NOTCHES],
    input logic signed           [  DFE_W-1:0]                  held_output_i,
    input logic signed           [  DFE_W-1:0]                  held_output_q,
    input logic                  [NOTCHES-1:0][FREQUENCY_W-1:0] window_frequency,
          kg_if_band_sample.sink                                sample_in
);

  localparam logic [NOTCHES-1:0][23:0] FREQUENCY_START = {24'hC0_0000, 24'h40_0000};

  logic window_step;
  logic settings_step;

  assign window_step   = step_q[STEP_WINDOW] && held_window_last;
  assign settings_step = step_q[STEP_SETTINGS] && held_window_last;

  // ==========================================================================
  // Sample spacing
  // ==========================================================================

  a_one_sample_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> step_q == '0);

  // ==========================================================================
  // Output of a sample
  // ==========================================================================

  a_blanked_is_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && sample_in.blanked |=> held_output_i == '0 && held_output_q == '0);

  a_disabled_pass_through :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && !sample_in.blanked && enable_setting == '0 |=>
          held_output_i == $past(
      sample_in.i
  ) && held_output_q == $past(
      sample_in.q
  ));

  // ==========================================================================
  // Settings
  // ==========================================================================

  a_settings_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && ($changed(
      enable_setting
  ) || $changed(
      shift_setting
  )) |-> $past(
      restart || settings_step
  ));

  a_window_frequency_at_window_end :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
      window_frequency
  ) |-> $past(
      window_step
  ));

  for (genvar notch = 0; notch < NOTCHES; notch++) begin : g_notch

    // ========================================================================
    // A disabled notch holds its start state
    // ========================================================================

    a_disabled_start_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        !enable_setting[notch] && !late_clear_q |->
            amplitude_i[notch] == '0 && amplitude_q[notch] == '0 && phase[notch] == '0
            && frequency[notch] == FREQUENCY_START[notch]
            && tone_i[notch] == '0 && tone_q[notch] == '0);

    a_disabled_reads_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        window_step && !enable_setting[notch] |=> window_frequency[notch] == '0);

    // ========================================================================
    // Frequency moves by one step a sample
    // ========================================================================

    // The frequency is compared from one accepted sample to the next, because
    // its two halves are written in different cycles.
    logic [23:0] frequency_now;
    logic [23:0] frequency_last;
    logic [23:0] step_last;
    logic        known_last;

    assign frequency_now = frequency[notch];

    always_ff @(posedge clk) begin
      if (!rst_n || restart) begin
        known_last <= 1'b0;
      end else if (accept) begin
        known_last     <= 1'b1;
        frequency_last <= frequency_now;
        step_last      <= 24'(1) << shift_setting;
      end
    end

    a_frequency_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        accept && known_last && frequency_now != frequency_last |->
            frequency_now == FREQUENCY_START[notch]
            || frequency_now - frequency_last == step_last
            || frequency_last - frequency_now == step_last);

  end

endmodule
