// ============================================================================
// kg_mitig_notch.sv : two frequency-tracking adaptive notches of one band
// ============================================================================

module kg_mitig_notch
  import kg_pkg::*;
  import kg_mitig_notch_table_pkg::*;
#(
    parameter int FREQUENCY_W = 16,
    parameter int SHIFT_W     = 4
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   restart,
    input  logic                    [NOTCHES-1:0]                  enable,
    input  logic                    [SHIFT_W-1:0]                  shift,
           kg_if_band_sample.sink                                  sample_in,
           kg_if_band_sample.source                                sample_out,
    output logic                    [NOTCHES-1:0][FREQUENCY_W-1:0] window_frequency
);

  // ==========================================================================
  // Widths and constants
  // ==========================================================================

  localparam int PHASE_W = 24;
  localparam int PHASE_LOW_W = PHASE_W / 2;
  localparam int PHASE_HIGH_W = PHASE_W - PHASE_LOW_W;
  localparam int TABLE_INDEX_W = 10;
  localparam int QUARTER_W = TABLE_INDEX_W - 2;
  localparam int TRIG_FIELD_W = NOTCH_TABLE_FIELD_W;
  localparam int NOTCH_TRIG_W = TRIG_FIELD_W + 1;
  localparam int AMPLITUDE_W = 27;
  localparam int AMPLITUDE_LOW_W = 14;
  localparam int AMPLITUDE_HIGH_W = AMPLITUDE_W - AMPLITUDE_LOW_W;
  localparam int ESTIMATE_SHIFT = 8;
  localparam int ESTIMATE_W = AMPLITUDE_W - ESTIMATE_SHIFT;
  localparam int TONE_PRODUCT_W = ESTIMATE_W + NOTCH_TRIG_W;
  localparam int TONE_ROUND_SHIFT = 15;
  localparam int TONE_W = 17;
  localparam int DIFFERENCE_W = TONE_W + 2;
  localparam int ERROR_PRODUCT_W = DFE_W + NOTCH_TRIG_W;
  localparam int ERROR_W = ERROR_PRODUCT_W + 1;
  localparam int UPDATE_SHIFT = 3;
  localparam int INCREMENT_W = ERROR_W - UPDATE_SHIFT;
  localparam int GRADIENT_PRODUCT_W = DFE_W + TONE_W;
  // Step numbers count cycles from the one in which the sample is accepted.
  // Notch 1 follows notch 0 one step later through the shared stages, and
  // every multiply takes its operands from registers.
  localparam int STEP_PHASE_LOW = 1;
  localparam int STEP_PHASE_HIGH = 2;
  localparam int STEP_ERROR = 1;
  localparam int STEP_TABLE = 3;
  localparam int STEP_FOLD = STEP_TABLE + 1;
  localparam int STEP_OUTPUT = 5;
  localparam int STEP_UPDATE = STEP_ERROR + 3;
  localparam int STEP_APPLY = STEP_UPDATE + 1;
  localparam int STEP_TONE = STEP_APPLY + 2;
  localparam int STEP_WINDOW = STEP_APPLY + 3;
  localparam int STEP_ROUND = STEP_TONE + 3;
  localparam int STEP_SETTINGS = STEP_ROUND + 1;
  localparam int STEPS = STEP_SETTINGS;

  localparam int WINDOW_LOG2 = $clog2(WINDOW_SAMPLES);

  typedef logic signed [DFE_W-1:0] component_t;
  typedef logic signed [NOTCH_TRIG_W-1:0] trig_t;
  typedef logic signed [AMPLITUDE_W-1:0] amplitude_t;
  typedef logic signed [ESTIMATE_W-1:0] estimate_t;
  typedef logic signed [TONE_W-1:0] tone_t;
  typedef logic signed [DIFFERENCE_W-1:0] difference_t;
  typedef logic signed [TONE_PRODUCT_W-1:0] tone_product_t;
  typedef logic signed [ERROR_PRODUCT_W-1:0] error_product_t;
  typedef logic signed [ERROR_W-1:0] error_t;
  typedef logic signed [GRADIENT_PRODUCT_W-1:0] gradient_product_t;
  typedef logic [PHASE_W-1:0] phase_t;

  localparam logic [NOTCHES-1:0][PHASE_W-1:0] FREQUENCY_START = {24'hC0_0000, 24'h40_0000};
  localparam trig_t COSINE_START = trig_t'(NOTCH_TABLE[0][2*TRIG_FIELD_W-1:TRIG_FIELD_W]);
  localparam tone_product_t TONE_ROUNDING = tone_product_t'(1 << (TONE_ROUND_SHIFT - 1));
  localparam error_t UPDATE_ROUNDING = error_t'(1 << (UPDATE_SHIFT - 1));
  localparam component_t OUTPUT_MAX = component_t'((1 << (DFE_W - 1)) - 1);
  localparam component_t OUTPUT_MIN = component_t'(1 << (DFE_W - 1));
  localparam amplitude_t AMPLITUDE_MAX = amplitude_t'((1 << (AMPLITUDE_W - 1)) - 1);
  localparam amplitude_t AMPLITUDE_MIN = amplitude_t'(1 << (AMPLITUDE_W - 1));

  // Saturation tests the bits above the result for a sign extension, to
  // keep a second carry chain off the adders in front
  function automatic component_t saturate_output(input difference_t value);
    if (value[DIFFERENCE_W-1:DFE_W-1] == '0 || value[DIFFERENCE_W-1:DFE_W-1] == '1) begin
      saturate_output = component_t'(value);
    end else begin
      saturate_output = value[DIFFERENCE_W-1] ? OUTPUT_MIN : OUTPUT_MAX;
    end
  endfunction

  // ==========================================================================
  // Step sequence and clears
  // ==========================================================================

  // Samples of a band come at least 12 cycles apart and the sequence of one
  // sample ends at step 11, so the steps of two samples never overlap. The
  // sample and its output are held once rather than staged.
  logic                 accept;
  logic       [STEPS:1] step_q;
  logic                 held_first;
  logic                 held_blanked;
  logic                 held_window_last;
  index_t               held_index;
  component_t           held_output_i;
  component_t           held_output_q;

  assign accept = sample_in.valid && !restart;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[STEPS-1:1], accept};
    end
  end

  // The bulk of the notch state takes the clear one cycle late from a flop
  // of its own, to keep the reset and restart nets small. Only the tone
  // estimates are read in the cycle after a restart, so they clear at once.
  (* dont_touch = "true" *)
  logic late_clear_q;

  always_ff @(posedge clk) begin
    late_clear_q <= !rst_n || restart;
  end

  // ==========================================================================
  // Settings, taken at a restart or after the last sample of a window
  // ==========================================================================

  logic [NOTCHES-1:0] enable_setting;
  logic [SHIFT_W-1:0] shift_setting;
  logic               settings_boundary;
  logic [NOTCHES-1:0] drop_state;

  assign settings_boundary = step_q[STEP_SETTINGS] && held_window_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_setting <= '0;
      shift_setting  <= '0;
    end else if (restart || settings_boundary) begin
      enable_setting <= enable;
      shift_setting  <= shift;
    end
  end

  for (genvar notch = 0; notch < NOTCHES; notch++) begin : g_drop
    assign drop_state[notch] = late_clear_q || (settings_boundary && !enable[notch]);
  end

  // ==========================================================================
  // Notch state
  // ==========================================================================

  amplitude_t  amplitude_i  [NOTCHES];
  amplitude_t  amplitude_q  [NOTCHES];
  phase_t      phase        [NOTCHES];
  phase_t      frequency    [NOTCHES];
  trig_t       cosine       [NOTCHES];
  trig_t       sine         [NOTCHES];
  tone_t       tone_i       [NOTCHES];
  tone_t       tone_q       [NOTCHES];

  // ==========================================================================
  // Step 0: output sample
  // ==========================================================================

  difference_t difference_i;
  difference_t difference_q;

  assign difference_i = difference_t'(sample_in.i) - difference_t'(tone_i[0])
      - difference_t'(tone_i[1]);
  assign difference_q = difference_t'(sample_in.q) - difference_t'(tone_q[0])
      - difference_t'(tone_q[1]);

  // The held sample loads on every input, so the restart stays off these
  // registers. A sample in the restart cycle is dropped by the step clear.
  always_ff @(posedge clk) begin
    if (sample_in.valid) begin
      held_first       <= sample_in.first;
      held_blanked     <= sample_in.blanked;
      held_window_last <= &sample_in.index[WINDOW_LOG2-1:0];
      held_index       <= sample_in.index;
      held_output_i    <= sample_in.blanked ? '0 : saturate_output(difference_i);
      held_output_q    <= sample_in.blanked ? '0 : saturate_output(difference_q);
    end
  end

  // The output waits until step 5 so that the frequencies of a window are
  // settled before its last sample reaches the window statistics.
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      sample_out.valid <= 1'b0;
    end else begin
      sample_out.valid <= step_q[STEP_OUTPUT];
    end
  end

  always_ff @(posedge clk) begin
    if (step_q[STEP_OUTPUT]) begin
      sample_out.first   <= held_first;
      sample_out.index   <= held_index;
      sample_out.i       <= held_output_i;
      sample_out.q       <= held_output_q;
      sample_out.blanked <= held_blanked;
    end
  end

  // ==========================================================================
  // Steps 1 and 2: phase advance, carry-split
  // ==========================================================================

  logic [NOTCHES-1:0] phase_carry;

  always_ff @(posedge clk) begin
    for (int notch = 0; notch < NOTCHES; notch++) begin
      if (drop_state[notch]) begin
        phase[notch]       <= '0;
        phase_carry[notch] <= 1'b0;
      end else if (enable_setting[notch]) begin
        if (step_q[STEP_PHASE_LOW]) begin
          {phase_carry[notch], phase[notch][PHASE_LOW_W-1:0]} <=
              (PHASE_LOW_W + 1)'(phase[notch][PHASE_LOW_W-1:0])
              + (PHASE_LOW_W + 1)'(frequency[notch][PHASE_LOW_W-1:0]);
        end
        if (step_q[STEP_PHASE_HIGH]) begin
          phase[notch][PHASE_W-1:PHASE_LOW_W] <= phase[notch][PHASE_W-1:PHASE_LOW_W]
              + frequency[notch][PHASE_W-1:PHASE_LOW_W] + PHASE_HIGH_W'(phase_carry[notch]);
        end
      end
    end
  end

  // ==========================================================================
  // Steps 1 to 5: error and gradient products, notch 0 then notch 1
  // ==========================================================================

  logic              error_slot;
  trig_t             error_cosine;
  trig_t             error_sine;
  tone_t             error_tone_i;
  tone_t             error_tone_q;
  error_product_t    product_i_cosine;
  error_product_t    product_q_sine;
  error_product_t    product_q_cosine;
  error_product_t    product_i_sine;
  gradient_product_t product_i_tone;
  gradient_product_t product_q_tone;

  // The products register their operands at step 1 (notch 0) and step 2
  // (notch 1). The held output is steady from step 1 on.
  assign error_slot   = step_q[STEP_ERROR+1];
  assign error_cosine = cosine[error_slot];
  assign error_sine   = sine[error_slot];
  assign error_tone_i = tone_i[error_slot];
  assign error_tone_q = tone_q[error_slot];

  kg_mitig_notch_product #(
      .A_W(DFE_W),
      .B_W(NOTCH_TRIG_W)
  ) u_product_i_cosine (
      .clk    (clk),
      .a      (held_output_i),
      .b      (error_cosine),
      .product(product_i_cosine)
  );

  kg_mitig_notch_product #(
      .A_W(DFE_W),
      .B_W(NOTCH_TRIG_W)
  ) u_product_q_sine (
      .clk    (clk),
      .a      (held_output_q),
      .b      (error_sine),
      .product(product_q_sine)
  );

  kg_mitig_notch_product #(
      .A_W(DFE_W),
      .B_W(NOTCH_TRIG_W)
  ) u_product_q_cosine (
      .clk    (clk),
      .a      (held_output_q),
      .b      (error_cosine),
      .product(product_q_cosine)
  );

  kg_mitig_notch_product #(
      .A_W(DFE_W),
      .B_W(NOTCH_TRIG_W)
  ) u_product_i_sine (
      .clk    (clk),
      .a      (held_output_i),
      .b      (error_sine),
      .product(product_i_sine)
  );

  kg_mitig_notch_product #(
      .A_W     (DFE_W),
      .B_W     (TONE_W),
      .A_SLICES(2),
      .B_SLICES(3)
  ) u_product_i_tone (
      .clk    (clk),
      .a      (held_output_i),
      .b      (error_tone_q),
      .product(product_i_tone)
  );

  kg_mitig_notch_product #(
      .A_W     (DFE_W),
      .B_W     (TONE_W),
      .A_SLICES(2),
      .B_SLICES(3)
  ) u_product_q_tone (
      .clk    (clk),
      .a      (held_output_q),
      .b      (error_tone_i),
      .product(product_q_tone)
  );

  // Step 4 (notch 0) and step 5 (notch 1): low half of the rounded error,
  // and step sign. The error of the quadrature component subtracts, so its
  // second product is inverted and the one goes into the rounding constant.
  // Two products and a constant can carry twice out of the low half.
  localparam int ERROR_LOW_W = UPDATE_SHIFT + AMPLITUDE_LOW_W;
  localparam int ERROR_HIGH_W = ERROR_PRODUCT_W - ERROR_LOW_W;
  localparam int ERROR_CARRY_W = 2;
  localparam int INCREMENT_HIGH_W = INCREMENT_W - AMPLITUDE_LOW_W;

  typedef logic [ERROR_LOW_W+ERROR_CARRY_W-1:0] error_low_t;
  typedef logic signed [INCREMENT_HIGH_W-1:0] increment_high_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // The rounded-off bits only carry
  error_low_t                       error_low_i;
  error_low_t                       error_low_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [AMPLITUDE_LOW_W-1:0] increment_low_i;
  logic       [AMPLITUDE_LOW_W-1:0] increment_low_q;
  logic       [  ERROR_CARRY_W-1:0] error_carry_i;
  logic       [  ERROR_CARRY_W-1:0] error_carry_q;
  logic       [   ERROR_HIGH_W-1:0] error_high_cosine_i;
  logic       [   ERROR_HIGH_W-1:0] error_high_sine_i;
  logic       [   ERROR_HIGH_W-1:0] error_high_cosine_q;
  logic       [   ERROR_HIGH_W-1:0] error_high_sine_q;
  phase_t                           frequency_addend;

  assign error_low_i = error_low_t'(product_i_cosine[ERROR_LOW_W-1:0])
      + error_low_t'(product_q_sine[ERROR_LOW_W-1:0]) + error_low_t'(UPDATE_ROUNDING);
  assign error_low_q = error_low_t'(product_q_cosine[ERROR_LOW_W-1:0])
      + {{ERROR_CARRY_W{1'b0}}, ~product_i_sine[ERROR_LOW_W-1:0]}
      + error_low_t'(UPDATE_ROUNDING) + error_low_t'(1);

  always_ff @(posedge clk) begin
    increment_low_i     <= error_low_i[ERROR_LOW_W-1:UPDATE_SHIFT];
    increment_low_q     <= error_low_q[ERROR_LOW_W-1:UPDATE_SHIFT];
    error_carry_i       <= error_low_i[ERROR_LOW_W+:ERROR_CARRY_W];
    error_carry_q       <= error_low_q[ERROR_LOW_W+:ERROR_CARRY_W];
    error_high_cosine_i <= product_i_cosine[ERROR_PRODUCT_W-1:ERROR_LOW_W];
    error_high_sine_i   <= product_q_sine[ERROR_PRODUCT_W-1:ERROR_LOW_W];
    error_high_cosine_q <= product_q_cosine[ERROR_PRODUCT_W-1:ERROR_LOW_W];
    error_high_sine_q   <= ~product_i_sine[ERROR_PRODUCT_W-1:ERROR_LOW_W];
  end

  always_ff @(posedge clk) begin
    if (step_q[STEP_UPDATE] || step_q[STEP_UPDATE+1]) begin
      if (product_i_tone < product_q_tone) begin
        frequency_addend <= phase_t'(1) << shift_setting;
      end else if (product_i_tone > product_q_tone) begin
        frequency_addend <= phase_t'('1) << shift_setting;
      end else begin
        frequency_addend <= '0;
      end
    end
  end

  // ==========================================================================
  // Steps 5 to 7: amplitude and frequency updates, carry-split
  // ==========================================================================

  // Both updates add a low half with its carry and then the high half one
  // step later. An amplitude that overflows in the high half is saturated
  // whole there. The frequency step down is the mask of ones from the shift
  // upward, which is -2^shift without an adder. The amplitude adders take
  // their operands from registers loaded one step ahead, and the writes are
  // enabled by registers of their own, to keep the step counter off them.
  typedef logic signed [AMPLITUDE_HIGH_W:0] amplitude_high_t;

  logic                                   update_slot;
  logic                                   apply_slot;
  amplitude_t                             amplitude_operand_i;
  amplitude_t                             amplitude_operand_q;
  logic            [    PHASE_HIGH_W-1:0] addend_high;
  logic                                   addend_carry;
  logic            [       PHASE_LOW_W:0] frequency_low_sum;
  logic            [   AMPLITUDE_LOW_W:0] amplitude_low_sum_i;
  logic            [   AMPLITUDE_LOW_W:0] amplitude_low_sum_q;
  increment_high_t                        increment_high_i;
  increment_high_t                        increment_high_q;
  logic                                   amplitude_carry_i;
  logic                                   amplitude_carry_q;
  logic            [AMPLITUDE_HIGH_W-1:0] amplitude_high_i;
  logic            [AMPLITUDE_HIGH_W-1:0] amplitude_high_q;
  amplitude_high_t                        amplitude_high_sum_i;
  amplitude_high_t                        amplitude_high_sum_q;

  // Write enables, one register per destination
  (* dont_touch = "true" *)
  logic            [         NOTCHES-1:0] amplitude_i_low_write;
  (* dont_touch = "true" *)
  logic            [         NOTCHES-1:0] amplitude_q_low_write;
  (* dont_touch = "true" *)
  logic            [         NOTCHES-1:0] frequency_low_write;
  (* dont_touch = "true" *)
  logic            [         NOTCHES-1:0] amplitude_i_high_write;
  (* dont_touch = "true" *)
  logic            [         NOTCHES-1:0] amplitude_q_high_write;
  (* dont_touch = "true" *)
  logic            [         NOTCHES-1:0] frequency_high_write;

  function automatic increment_high_t add_increment(input logic [ERROR_HIGH_W-1:0] cosine_part,
                                                    input logic [ERROR_HIGH_W-1:0] sine_part,
                                                    input logic [ERROR_CARRY_W-1:0] carry);
    add_increment = increment_high_t'($signed(cosine_part)) +
        increment_high_t'($signed(sine_part)) + increment_high_t'(carry);
  endfunction

  function automatic amplitude_high_t add_high(input logic [AMPLITUDE_HIGH_W-1:0] amplitude_high,
                                               input increment_high_t increment_high,
                                               input logic carry);
    add_high = amplitude_high_t'($signed(amplitude_high)) + amplitude_high_t'(increment_high) +
        amplitude_high_t'({1'b0, carry});
  endfunction

  function automatic logic overflow(input amplitude_high_t sum);
    overflow = sum[AMPLITUDE_HIGH_W] != sum[AMPLITUDE_HIGH_W-1];
  endfunction

  function automatic amplitude_t saturated(input amplitude_high_t sum);
    saturated = sum[AMPLITUDE_HIGH_W] ? AMPLITUDE_MIN : AMPLITUDE_MAX;
  endfunction

  // Write enables, notch 0 at steps 5 (low) and 6 (high), notch 1 a step later
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      amplitude_i_low_write  <= '0;
      amplitude_q_low_write  <= '0;
      frequency_low_write    <= '0;
      amplitude_i_high_write <= '0;
      amplitude_q_high_write <= '0;
      frequency_high_write   <= '0;
    end else begin
      for (int notch = 0; notch < NOTCHES; notch++) begin
        amplitude_i_low_write[notch] <= step_q[STEP_APPLY-1+notch] && !held_blanked
            && enable_setting[notch];
        amplitude_q_low_write[notch] <= step_q[STEP_APPLY-1+notch] && !held_blanked
            && enable_setting[notch];
        frequency_low_write[notch] <= step_q[STEP_APPLY-1+notch] && !held_blanked
            && enable_setting[notch];
      end
      amplitude_i_high_write <= amplitude_i_low_write;
      amplitude_q_high_write <= amplitude_q_low_write;
      frequency_high_write   <= frequency_low_write;
    end
  end

  // Operands, loaded at step 4 (notch 0) and step 5 (notch 1)
  assign update_slot = step_q[STEP_UPDATE+1];

  always_ff @(posedge clk) begin
    amplitude_operand_i <= amplitude_i[update_slot];
    amplitude_operand_q <= amplitude_q[update_slot];
  end

  assign apply_slot = step_q[STEP_APPLY+1];
  assign frequency_low_sum = (PHASE_LOW_W + 1)'(frequency[apply_slot][PHASE_LOW_W-1:0])
      + (PHASE_LOW_W + 1)'(frequency_addend[PHASE_LOW_W-1:0]);
  assign amplitude_low_sum_i = (AMPLITUDE_LOW_W + 1)'(amplitude_operand_i[AMPLITUDE_LOW_W-1:0])
      + (AMPLITUDE_LOW_W + 1)'(increment_low_i);
  assign amplitude_low_sum_q = (AMPLITUDE_LOW_W + 1)'(amplitude_operand_q[AMPLITUDE_LOW_W-1:0])
      + (AMPLITUDE_LOW_W + 1)'(increment_low_q);
  assign amplitude_high_sum_i = add_high(amplitude_high_i, increment_high_i, amplitude_carry_i);
  assign amplitude_high_sum_q = add_high(amplitude_high_q, increment_high_q, amplitude_carry_q);

  always_ff @(posedge clk) begin
    addend_high       <= frequency_addend[PHASE_W-1:PHASE_LOW_W];
    addend_carry      <= frequency_low_sum[PHASE_LOW_W];
    increment_high_i  <= add_increment(error_high_cosine_i, error_high_sine_i, error_carry_i);
    increment_high_q  <= add_increment(error_high_cosine_q, error_high_sine_q, error_carry_q);
    amplitude_carry_i <= amplitude_low_sum_i[AMPLITUDE_LOW_W];
    amplitude_carry_q <= amplitude_low_sum_q[AMPLITUDE_LOW_W];
    amplitude_high_i  <= amplitude_operand_i[AMPLITUDE_W-1:AMPLITUDE_LOW_W];
    amplitude_high_q  <= amplitude_operand_q[AMPLITUDE_W-1:AMPLITUDE_LOW_W];
  end

  always_ff @(posedge clk) begin
    for (int notch = 0; notch < NOTCHES; notch++) begin
      if (drop_state[notch]) begin
        amplitude_i[notch] <= '0;
        amplitude_q[notch] <= '0;
        frequency[notch]   <= FREQUENCY_START[notch];
      end else begin
        if (amplitude_i_low_write[notch]) begin
          amplitude_i[notch][AMPLITUDE_LOW_W-1:0] <= amplitude_low_sum_i[AMPLITUDE_LOW_W-1:0];
        end
        if (amplitude_q_low_write[notch]) begin
          amplitude_q[notch][AMPLITUDE_LOW_W-1:0] <= amplitude_low_sum_q[AMPLITUDE_LOW_W-1:0];
        end
        if (frequency_low_write[notch]) begin
          frequency[notch][PHASE_LOW_W-1:0] <= frequency_low_sum[PHASE_LOW_W-1:0];
        end
        if (amplitude_i_high_write[notch]) begin
          if (overflow(amplitude_high_sum_i)) begin
            amplitude_i[notch] <= saturated(amplitude_high_sum_i);
          end else begin
            amplitude_i[notch][AMPLITUDE_W-1:AMPLITUDE_LOW_W] <=
                amplitude_high_sum_i[AMPLITUDE_HIGH_W-1:0];
          end
        end
        if (amplitude_q_high_write[notch]) begin
          if (overflow(amplitude_high_sum_q)) begin
            amplitude_q[notch] <= saturated(amplitude_high_sum_q);
          end else begin
            amplitude_q[notch][AMPLITUDE_W-1:AMPLITUDE_LOW_W] <=
                amplitude_high_sum_q[AMPLITUDE_HIGH_W-1:0];
          end
        end
        if (frequency_high_write[notch]) begin
          frequency[notch][PHASE_W-1:PHASE_LOW_W] <= frequency[notch][PHASE_W-1:PHASE_LOW_W]
              + addend_high + PHASE_HIGH_W'(addend_carry);
        end
      end
    end
  end

  // ==========================================================================
  // Steps 3 to 5: table read and quadrant fold
  // ==========================================================================

  logic                       table_slot;
  logic  [ TABLE_INDEX_W-1:0] table_index;
  logic  [2*TRIG_FIELD_W-1:0] table_entry;
  logic  [               1:0] table_quadrant;
  logic                       fold_slot;
  trig_t                      table_cosine;
  trig_t                      table_sine;
  trig_t                      folded_cosine;
  trig_t                      folded_sine;

  assign table_slot  = step_q[STEP_TABLE+1];
  assign table_index = phase[table_slot][PHASE_W-1-:TABLE_INDEX_W];

  always_ff @(posedge clk) begin
    table_entry    <= NOTCH_TABLE[table_index[QUARTER_W-1:0]];
    table_quadrant <= table_index[TABLE_INDEX_W-1:QUARTER_W];
  end

  assign fold_slot    = step_q[STEP_FOLD+1];
  assign table_cosine = trig_t'({1'b0, table_entry[2*TRIG_FIELD_W-1:TRIG_FIELD_W]});
  assign table_sine   = trig_t'({1'b0, table_entry[TRIG_FIELD_W-1:0]});

  always_comb begin
    unique case (table_quadrant)
      2'd0: begin
        folded_cosine = table_cosine;
        folded_sine   = table_sine;
      end
      2'd1: begin
        folded_cosine = -table_sine;
        folded_sine   = table_cosine;
      end
      2'd2: begin
        folded_cosine = -table_cosine;
        folded_sine   = -table_sine;
      end
      default: begin
        folded_cosine = table_sine;
        folded_sine   = -table_cosine;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    for (int notch = 0; notch < NOTCHES; notch++) begin
      if (drop_state[notch]) begin
        cosine[notch] <= COSINE_START;
        sine[notch]   <= '0;
      end else if ((step_q[STEP_FOLD] || step_q[STEP_FOLD+1]) && fold_slot == notch[0]) begin
        cosine[notch] <= folded_cosine;
        sine[notch]   <= folded_sine;
      end
    end
  end

  // ==========================================================================
  // Steps 7 to 11: tone estimates for the next sample, notch 0 then notch 1
  // ==========================================================================

  logic          tone_slot;
  estimate_t     estimate_i;
  estimate_t     estimate_q;
  trig_t         tone_cosine;
  trig_t         tone_sine;
  tone_product_t product_estimate_i_cosine;
  tone_product_t product_estimate_q_sine;
  tone_product_t product_estimate_i_sine;
  tone_product_t product_estimate_q_cosine;
  tone_product_t tone_sum_i;
  tone_product_t tone_sum_q;
  logic          round_slot;
  logic          round_step;

  // The products register their operands at step 7 (notch 0) and step 8
  // (notch 1).
  assign tone_slot   = step_q[STEP_TONE+1];
  assign estimate_i  = estimate_t'(amplitude_i[tone_slot] >>> ESTIMATE_SHIFT);
  assign estimate_q  = estimate_t'(amplitude_q[tone_slot] >>> ESTIMATE_SHIFT);
  assign tone_cosine = cosine[tone_slot];
  assign tone_sine   = sine[tone_slot];

  kg_mitig_notch_product #(
      .A_W     (ESTIMATE_W),
      .B_W     (NOTCH_TRIG_W),
      .A_SLICES(3),
      .B_SLICES(2)
  ) u_product_estimate_i_cosine (
      .clk    (clk),
      .a      (estimate_i),
      .b      (tone_cosine),
      .product(product_estimate_i_cosine)
  );

  kg_mitig_notch_product #(
      .A_W     (ESTIMATE_W),
      .B_W     (NOTCH_TRIG_W),
      .A_SLICES(3),
      .B_SLICES(2)
  ) u_product_estimate_q_sine (
      .clk    (clk),
      .a      (estimate_q),
      .b      (tone_sine),
      .product(product_estimate_q_sine)
  );

  kg_mitig_notch_product #(
      .A_W     (ESTIMATE_W),
      .B_W     (NOTCH_TRIG_W),
      .A_SLICES(3),
      .B_SLICES(2)
  ) u_product_estimate_i_sine (
      .clk    (clk),
      .a      (estimate_i),
      .b      (tone_sine),
      .product(product_estimate_i_sine)
  );

  kg_mitig_notch_product #(
      .A_W     (ESTIMATE_W),
      .B_W     (NOTCH_TRIG_W),
      .A_SLICES(3),
      .B_SLICES(2)
  ) u_product_estimate_q_cosine (
      .clk    (clk),
      .a      (estimate_q),
      .b      (tone_cosine),
      .product(product_estimate_q_cosine)
  );

  assign round_slot = step_q[STEP_ROUND+1];
  assign round_step = step_q[STEP_ROUND] || step_q[STEP_ROUND+1];
  assign tone_sum_i = product_estimate_i_cosine - product_estimate_q_sine + TONE_ROUNDING;
  assign tone_sum_q = product_estimate_i_sine + product_estimate_q_cosine + TONE_ROUNDING;

  always_ff @(posedge clk) begin
    for (int notch = 0; notch < NOTCHES; notch++) begin
      if (!rst_n || restart || (settings_boundary && !enable[notch])) begin
        tone_i[notch] <= '0;
        tone_q[notch] <= '0;
      end else if (round_step && round_slot == notch[0]) begin
        tone_i[notch] <= tone_t'(tone_sum_i >>> TONE_ROUND_SHIFT);
        tone_q[notch] <= tone_t'(tone_sum_q >>> TONE_ROUND_SHIFT);
      end
    end
  end

  // ==========================================================================
  // Frequencies of the window
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_frequency <= '0;
    end else if (step_q[STEP_WINDOW] && held_window_last) begin
      for (int notch = 0; notch < NOTCHES; notch++) begin
        window_frequency[notch] <= enable_setting[notch]
            ? frequency[notch][PHASE_W-1-:FREQUENCY_W] : '0;
      end
    end
  end

endmodule
