// ============================================================================
// kg_ingest_histogram.sv : ADC code histograms over aligned windows
// ============================================================================

module kg_ingest_histogram
  import kg_pkg::*;
#(
    parameter int LOG2_MAX = 24
) (
    input logic clk,
    input logic rst_n,

    // Settings
    input logic [4:0] histogram_log2,

    // Sample stream
    input logic                        sample_valid,
    input logic                        sample_first,
    input logic [        LOG2_MAX-1:0] sample_offset,
    input logic [CONVERTERS*ADC_W-1:0] sample_codes,

    // Last completed window
    output logic [CONVERTERS-1:0][HIST_BINS-1:0][HIST_COUNT_W-1:0] histogram,
    output logic [          15:0]                                  sequence_number,
    output logic                                                   done,

    // Outer-code counts of that window, for the gain loop
    output logic [  HIST_COUNT_W:0] outer_l1,
    output logic [HIST_COUNT_W-1:0] outer_l5,
    output logic [             4:0] window_log2
);

  localparam int LOG2_MIN = 10;

  // Codes 0 to 3 and 12 to 15
  function automatic logic outer(input logic [ADC_W-1:0] code);
    outer = (code[ADC_W-1] == code[ADC_W-2]);
  endfunction

  // ==========================================================================
  // Window length
  // ==========================================================================

  logic [         4:0] log2_q;
  logic [         4:0] log2_clamped;
  logic [LOG2_MAX-1:0] mask_q;
  logic                length_changed_q;

  always_comb begin
    if (histogram_log2 < 5'(LOG2_MIN)) begin
      log2_clamped = 5'(LOG2_MIN);
    end else if (histogram_log2 > 5'(LOG2_MAX)) begin
      log2_clamped = 5'(LOG2_MAX);
    end else begin
      log2_clamped = histogram_log2;
    end
  end

  // A new length drops the window in progress, and counting resumes at the
  // next boundary of the new length.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log2_q           <= 5'(LOG2_MIN);
      mask_q           <= LOG2_MAX'((1 << LOG2_MIN) - 1);
      length_changed_q <= 1'b0;
    end else begin
      log2_q           <= log2_clamped;
      mask_q           <= ~({LOG2_MAX{1'b1}} << log2_clamped);
      length_changed_q <= (log2_clamped != log2_q);
    end
  end

  // ==========================================================================
  // Window position
  // ==========================================================================

  logic                        stage_valid_q;
  logic                        stage_first_q;
  logic                        stage_start_q;
  logic                        stage_end_q;
  logic [CONVERTERS*ADC_W-1:0] stage_codes_q;
  logic                        window_start;

  // The valid and start flags steer every bin counter, so they are also
  // registered once per converter to split that load. The copies are equal
  // registers and carry dont_touch so that synthesis keeps them apart.
  (* dont_touch = "true" *)
  logic [      CONVERTERS-1:0] count_valid_q;
  (* dont_touch = "true" *)
  logic [      CONVERTERS-1:0] count_start_q;

  assign window_start = (sample_offset & mask_q) == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      count_valid_q <= '0;
    end else begin
      stage_valid_q <= sample_valid;
      count_valid_q <= {CONVERTERS{sample_valid}};
    end
  end

  always_ff @(posedge clk) begin
    if (sample_valid) begin
      stage_first_q <= sample_first;
      stage_start_q <= window_start;
      stage_end_q   <= (sample_offset & mask_q) == mask_q;
      stage_codes_q <= sample_codes;
      count_start_q <= {CONVERTERS{window_start}};
    end
  end

  // ==========================================================================
  // Bin counters
  // ==========================================================================

  logic [  CONVERTERS-1:0][HIST_BINS-1:0][HIST_COUNT_W-1:0] bins_q;
  logic [  CONVERTERS-1:0][HIST_BINS-1:0][HIST_COUNT_W-1:0] bins_next;
  logic [  HIST_COUNT_W:0]                                  outer_l1_q;
  logic [  HIST_COUNT_W:0]                                  outer_l1_next;
  logic [HIST_COUNT_W-1:0]                                  outer_l5_q;
  logic [HIST_COUNT_W-1:0]                                  outer_l5_next;
  logic                                                     full_q;
  logic                                                     publish;

  always_comb begin
    for (int converter = 0; converter < CONVERTERS; converter++) begin
      for (int bin = 0; bin < HIST_BINS; bin++) begin
        bins_next[converter][bin] = (count_start_q[converter] ? '0 : bins_q[converter][bin]) +
            HIST_COUNT_W'(stage_codes_q[converter*ADC_W+:ADC_W] == ADC_W'(bin));
      end
    end
    outer_l1_next = (stage_start_q ? '0 : outer_l1_q) +
        (HIST_COUNT_W + 1)'(outer(stage_codes_q[CONV_L1_I*ADC_W+:ADC_W])) +
        (HIST_COUNT_W + 1)'(outer(stage_codes_q[CONV_L1_Q*ADC_W+:ADC_W]));
    outer_l5_next = (stage_start_q ? '0 : outer_l5_q) +
        HIST_COUNT_W'(outer(stage_codes_q[CONV_L5*ADC_W+:ADC_W]));
  end

  // The first sample of a timebase opens a full window only if it sits on
  // a boundary, so a window cut by a restart is never reported.
  assign publish = stage_valid_q && stage_end_q && full_q && !stage_first_q && !length_changed_q;

  always_ff @(posedge clk) begin
    for (int converter = 0; converter < CONVERTERS; converter++) begin
      if (count_valid_q[converter]) begin
        bins_q[converter] <= bins_next[converter];
      end
    end
    if (stage_valid_q) begin
      outer_l1_q <= outer_l1_next;
      outer_l5_q <= outer_l5_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full_q <= 1'b0;
    end else if (length_changed_q) begin
      full_q <= 1'b0;
    end else if (stage_valid_q) begin
      if (stage_first_q) begin
        full_q <= stage_start_q;
      end else if (stage_start_q) begin
        full_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Publication
  // ==========================================================================

  // The counts are copied from the counters a cycle after the last sample,
  // which keeps the bin adders out of the path to the published copy.
  logic publish_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      publish_q       <= 1'b0;
      histogram       <= '0;
      sequence_number <= '0;
      done            <= 1'b0;
      outer_l1        <= '0;
      outer_l5        <= '0;
      window_log2     <= 5'(LOG2_MIN);
    end else begin
      publish_q <= publish;
      done      <= publish_q;
      if (publish) begin
        window_log2 <= log2_q;
      end
      if (publish_q) begin
        histogram       <= bins_q;
        sequence_number <= sequence_number + 1'b1;
        outer_l1        <= outer_l1_q;
        outer_l5        <= outer_l5_q;
      end
    end
  end

endmodule
