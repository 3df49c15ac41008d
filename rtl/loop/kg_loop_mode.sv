// ============================================================================
// kg_loop_mode.sv : Tong search and bump-jump monitor
// ============================================================================

module kg_loop_mode
  import kg_pkg::*;
  import kg_loop_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        start,
    input loop_job_t                   job,
    input logic      [MAGNITUDE_W-1:0] magnitude_prompt,
    input logic      [MAGNITUDE_W-1:0] magnitude_very_early,
    input logic      [MAGNITUDE_W-1:0] magnitude_very_late,

    output logic [        7:0] tong_count,
    output logic               detected,
    output logic [        7:0] early_count,
    output logic [        7:0] late_count,
    output logic [EPOCH_W-1:0] hold_epoch,
    output logic               hold_valid,
    output logic               slew_valid,
    output logic [       31:0] slew_value,
    output logic               switch_tracking
);

  // ==========================================================================
  // Comparisons
  // ==========================================================================

  logic step_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q <= 1'b0;
    end else begin
      step_q <= start;
    end
  end

  loop_mode_e               mode_q;
  logic                     entry_q;
  logic                     counted_q;
  logic                     above_threshold_q;
  logic                     early_wins_q;
  logic                     late_wins_q;
  logic       [        7:0] initial_count_q;
  logic       [        7:0] detect_count_q;
  logic       [       15:0] step_size_q;
  logic       [        7:0] bump_limit_q;
  logic       [       15:0] very_early_q;
  logic       [       15:0] very_late_q;
  logic       [        7:0] tong_count_q;
  logic                     detected_q;
  logic       [        7:0] early_count_q;
  logic       [        7:0] late_count_q;
  logic       [EPOCH_W-1:0] next_epoch_q;
  logic       [EPOCH_W-1:0] hold_epoch_q;
  logic                     hold_valid_q;
  logic       [EPOCH_W-1:0] since_hold;

  assign since_hold = job.epoch - job.state.hold_epoch;

  always_ff @(posedge clk) begin
    if (start) begin
      mode_q            <= job.mode;
      entry_q           <= !job.state.mode_valid || job.state.last_mode != job.mode;
      counted_q         <= !job.state.hold_valid || !since_hold[EPOCH_W-1];
      above_threshold_q <= magnitude_prompt > MAGNITUDE_W'(job.state.tong_threshold);
      early_wins_q      <= magnitude_very_early > magnitude_prompt;
      late_wins_q       <= magnitude_very_late > magnitude_prompt;
      initial_count_q   <= job.state.tong[7:0];
      detect_count_q    <= job.state.tong[15:8];
      step_size_q       <= job.state.tong[31:16];
      bump_limit_q      <= job.state.bump_limit;
      very_early_q      <= job.state.very_early;
      very_late_q       <= job.state.very_late;
      tong_count_q      <= job.state.tong_count;
      detected_q        <= job.state.detected;
      early_count_q     <= job.state.early_count;
      late_count_q      <= job.state.late_count;
      next_epoch_q      <= job.epoch + EPOCH_W'(2);
      hold_epoch_q      <= job.state.hold_epoch;
      hold_valid_q      <= job.state.hold_valid;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  function automatic logic [7:0] count_step(input logic [7:0] count, input logic up);
    if (up) begin
      return (count == 8'hFF) ? count : count + 1'b1;
    end
    return (count == '0) ? count : count - 1'b1;
  endfunction

  logic [7:0] tong_start;
  logic       detected_start;
  logic [7:0] tong_next;
  logic [7:0] early_start;
  logic [7:0] late_start;
  logic [7:0] early_next;
  logic [7:0] late_next;

  assign tong_start     = (mode_q == LOOP_TONG && entry_q) ? initial_count_q : tong_count_q;
  assign detected_start = (mode_q == LOOP_TONG && entry_q) ? 1'b0 : detected_q;
  assign tong_next      = count_step(tong_start, above_threshold_q);
  assign early_start    = (mode_q == LOOP_TRACKING && entry_q) ? '0 : early_count_q;
  assign late_start     = (mode_q == LOOP_TRACKING && entry_q) ? '0 : late_count_q;
  assign early_next     = count_step(early_start, early_wins_q);
  assign late_next      = count_step(late_start, late_wins_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid      <= 1'b0;
      slew_valid      <= 1'b0;
      switch_tracking <= 1'b0;
    end else if (step_q) begin
      tong_count      <= tong_start;
      detected        <= detected_start;
      early_count     <= early_start;
      late_count      <= late_start;
      hold_epoch      <= hold_epoch_q;
      hold_valid      <= hold_valid_q;
      slew_valid      <= 1'b0;
      slew_value      <= '0;
      switch_tracking <= 1'b0;

      // Tong search
      if (mode_q == LOOP_TONG && !detected_start && counted_q) begin
        tong_count <= tong_next;
        if (tong_next >= detect_count_q) begin
          detected        <= 1'b1;
          switch_tracking <= 1'b1;
        end else if (tong_next == '0) begin
          tong_count <= initial_count_q;
          slew_valid <= 1'b1;
          slew_value <= 32'($signed(step_size_q));
          hold_epoch <= next_epoch_q;
          hold_valid <= 1'b1;
        end
      end

      // Bump-jump
      if (mode_q == LOOP_TRACKING && bump_limit_q != '0 && counted_q) begin
        early_count <= early_next;
        late_count  <= late_next;
        if (early_next >= bump_limit_q || late_next >= bump_limit_q) begin
          early_count <= '0;
          late_count  <= '0;
          slew_valid  <= 1'b1;
          slew_value  <= 32'($signed((early_next >= bump_limit_q) ? very_early_q : very_late_q));
          hold_epoch  <= next_epoch_q;
          hold_valid  <= 1'b1;
        end
      end
    end
  end

endmodule
