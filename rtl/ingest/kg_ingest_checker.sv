// ============================================================================
// kg_ingest_checker.sv : assertions for sample ingest
// ============================================================================

module kg_ingest_checker
  import kg_pkg::*;
(
    input logic adc_clk,
    input logic adc_rst_n,
    input logic core_clk,
    input logic core_rst_n,

    // Sample stream and timebase
    input logic               raw_valid,
    input logic               raw_first,
    input logic [COUNT_W-1:0] raw_count,
    input logic               restart,
    input logic               open,
    input logic [COUNT_W-1:0] first_count,
    input logic [COUNT_W-1:0] latest_count,

    // Core side of the restart handshake
    input logic core_request,
    input logic core_ack,
    input logic fifo_rd_valid,
    input logic fifo_rd_ready,
    input logic word_dst_valid,

    // ADC side of the restart handshake
    input logic adc_request,
    input logic adc_ack,
    input logic fifo_wr_valid,
    input logic fifo_wr_ready,
    input logic fifo_wr_first,
    input logic word_src_valid,
    input logic word_src_ready,

    // Ports and status
    input logic [ GAIN_W-1:0] agc_l1_gain,
    input logic [ GAIN_W-1:0] agc_l5_gain,
    input logic               adc_count_valid,
    input logic               status_open,
    input logic               status_clock_lost,
    input logic [COUNT_W-1:0] status_first_count,
    input logic [COUNT_W-1:0] status_latest_count,
    input logic [       15:0] histogram_sequence,
    input logic               event_restart,
    input logic               event_clock_lost,
    input logic               event_histogram_done
);

  // ==========================================================================
  // Tracking state
  // ==========================================================================

  logic               have_last_q;
  logic [COUNT_W-1:0] last_count_q;
  logic               awaiting_first_q;
  logic               word_seen_q;
  logic               ack_before_open_q;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      have_last_q       <= 1'b0;
      awaiting_first_q  <= 1'b0;
      word_seen_q       <= 1'b0;
      ack_before_open_q <= 1'b0;
    end else begin
      if (restart) begin
        have_last_q      <= 1'b0;
        awaiting_first_q <= 1'b1;
      end else if (raw_valid) begin
        have_last_q      <= 1'b1;
        awaiting_first_q <= 1'b0;
      end

      if (!core_request) begin
        word_seen_q <= 1'b0;
      end else if (word_dst_valid) begin
        word_seen_q <= 1'b1;
      end

      if (!core_request || open) begin
        ack_before_open_q <= 1'b0;
      end else if (core_ack) begin
        ack_before_open_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (raw_valid) begin
      last_count_q <= raw_count;
    end
  end

  // Properties are kept out of the formatter, which splits them badly
  // verilog_format: off

  // ==========================================================================
  // Sample stream
  // ==========================================================================

  a_count_steps_by_one :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    raw_valid && have_last_q && !restart |-> raw_count == last_count_q + 1'b1);

  a_first_only_after_restart :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    raw_valid |-> raw_first == awaiting_first_q);

  a_first_has_restart_count :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    raw_valid && raw_first |-> raw_count == first_count);

  a_valid_only_open :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    raw_valid |-> open && !restart);

  a_latest_follows_stream :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    raw_valid |-> latest_count == raw_count);

  a_restart_opens :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    restart == (open && !$past(open)));

  a_quiet_in_core_reset :
  assert property (@(posedge core_clk)
    !core_rst_n |=> !raw_valid && !restart && !open && !event_clock_lost && !event_histogram_done);

  // ==========================================================================
  // Restart handshake, core side
  // ==========================================================================

  a_request_after_drain :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    $rose(core_request) |-> $past(!core_ack && !fifo_rd_valid));

  a_read_open_or_drop :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    fifo_rd_ready |-> fifo_rd_valid && (core_ack || !core_request));

  a_open_after_word_and_ack :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    restart |-> $past(word_seen_q) && $past(core_ack) && $past(core_request));

  // ==========================================================================
  // Restart handshake, ADC side
  // ==========================================================================

  a_ack_rises_on_request :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    $rose(adc_ack) |-> $past(adc_request));

  a_ack_falls_on_drop :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    $fell(adc_ack) |-> $past(!adc_request) || $past(!adc_rst_n));

  // The core side empties the FIFO faster than it fills, so no sample of a
  // running timebase is ever refused. The FIFO refuses every write while the
  // ADC side is in reset, and a one-edge reset released by the edge that
  // takes it is already gone from the unsampled disable condition, so the
  // sampled reset is part of the antecedent.
  a_write_never_refused :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    adc_rst_n && adc_ack && adc_request && adc_count_valid |-> fifo_wr_ready);

  a_write_needs_request :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    fifo_wr_valid |-> adc_request && fifo_wr_ready && (adc_ack || fifo_wr_first));

  a_first_sample_with_word :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    (fifo_wr_valid && fifo_wr_first) == (word_src_valid && word_src_ready));

  a_first_starts_timebase :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    fifo_wr_valid && fifo_wr_first |-> !adc_ack);

  a_quiet_in_adc_reset :
  assert property (@(posedge adc_clk)
    !adc_rst_n |=> agc_l1_gain == '0 && agc_l5_gain == '0 && !adc_count_valid && !adc_ack);

  // ==========================================================================
  // Status and events
  // ==========================================================================

  a_clock_lost_pulse :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    event_clock_lost == (status_clock_lost && !$past(status_clock_lost)));

  a_clock_lost_clears :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    raw_valid |=> !status_clock_lost);

  a_restart_event :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    event_restart == restart);

  a_histogram_sequence :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    event_histogram_done |-> histogram_sequence == $past(histogram_sequence) + 1'b1);

  a_status_mirrors_timebase :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    status_open == open && status_first_count == first_count && status_latest_count == latest_count);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_restart :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) restart);

  c_clock_lost :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) event_clock_lost);

  c_histogram :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) event_histogram_done);

  c_start_abandoned :
  cover property (@(posedge core_clk) disable iff (!core_rst_n)
    $fell(core_request) && !$past(open) && $past(ack_before_open_q));

  c_min_spacing :
  cover property (@(posedge core_clk) disable iff (!core_rst_n)
    raw_valid ##RAW_SPACING_MIN raw_valid);

  // verilog_format: on

endmodule
