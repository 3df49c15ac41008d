// ============================================================================
// kg_time_event_drop_checker.sv : event tags written, dropped and counted
// ============================================================================

module kg_time_event_drop_checker
  import kg_pkg::*;
#(
    parameter int EVENT_NUMBER_W = 8,
    parameter int DROP_W         = 16
) (
    input logic clk,
    input logic rst_n,

    input logic               event_in,
    input logic               enable,
    input logic [COUNT_W-1:0] count,
    input logic               count_valid,

    input logic                      fifo_valid,
    input logic                      fifo_ready,
    input logic [EVENT_NUMBER_W-1:0] fifo_number,
    input logic [       COUNT_W-1:0] fifo_count,
    input logic [        DROP_W-1:0] dropped
);

  // ==========================================================================
  // Input samples
  // ==========================================================================

  // The input is sampled at every edge as the tagger samples it. A rise is
  // seen in the cycle after the edge that first sampled it high.
  logic               sample_q;
  logic               sample_last_q;
  logic               rise;
  logic               short_pulse;
  logic [COUNT_W-1:0] rise_count_q;
  logic [COUNT_W-1:0] next_count_q;
  logic               rise_last_q;
  logic               rise_before_q;

  assign rise        = sample_q && !sample_last_q;
  assign short_pulse = (sample_q != sample_last_q) && (event_in != sample_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_q      <= 1'b0;
      sample_last_q <= 1'b0;
      rise_last_q   <= 1'b0;
      rise_before_q <= 1'b0;
    end else begin
      sample_q      <= event_in;
      sample_last_q <= sample_q;
      rise_last_q   <= rise;
      rise_before_q <= rise_last_q;
    end
  end

  // Receiver count of the edge that sampled the rise, and of the edge after
  always_ff @(posedge clk) begin
    if (rise) begin
      rise_count_q <= count;
    end
    if (rise_last_q) begin
      next_count_q <= count;
    end
  end

  // ==========================================================================
  // Tags, drops and edges
  // ==========================================================================

  // Edges are counted only while the tagger has been enabled, with a valid
  // count and pulses of at least two samples, at every edge since reset.
  // Otherwise an edge may be missed by the specification.
  logic                      steady_q;
  logic [EVENT_NUMBER_W-1:0] seen_q;
  logic [EVENT_NUMBER_W-1:0] tagged_q;
  logic [EVENT_NUMBER_W-1:0] backlog;
  logic [        DROP_W-1:0] dropped_last_q;
  logic                      full_last_q;
  logic                      drop;
  logic [               3:0] disabled_q;

  assign drop    = dropped != dropped_last_q;
  assign backlog = seen_q - tagged_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      steady_q       <= 1'b1;
      seen_q         <= '0;
      tagged_q       <= '0;
      dropped_last_q <= '0;
      full_last_q    <= 1'b0;
      disabled_q     <= '0;
    end else begin
      if (!enable || !count_valid || short_pulse) begin
        steady_q <= 1'b0;
      end
      seen_q         <= seen_q + EVENT_NUMBER_W'(rise);
      tagged_q       <= tagged_q + EVENT_NUMBER_W'(fifo_valid) + EVENT_NUMBER_W'(drop);
      dropped_last_q <= dropped;
      full_last_q    <= !fifo_ready;
      disabled_q     <= {disabled_q[2:0], !enable};
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  a_no_write_when_full :
  assert property (@(posedge clk) !rst_n || !fifo_valid || fifo_ready);

  a_drop_counted_when_full :
  assert property (@(posedge clk)
    !rst_n || !drop || (full_last_q && dropped == dropped_last_q + 1'b1));

  a_drop_saturates :
  assert property (@(posedge clk) !rst_n || dropped_last_q != '1 || dropped == '1);

  a_not_both :
  assert property (@(posedge clk) !rst_n || !(fifo_valid && drop));

  // Event numbers run on through drops, so firmware sees every gap
  a_number_next :
  assert property (@(posedge clk)
    !rst_n || !fifo_valid || dropped == '1 || fifo_number == tagged_q + 1'b1);

  a_tag_count :
  assert property (@(posedge clk)
    !rst_n || !fifo_valid || !steady_q ||
      fifo_count == rise_count_q || fifo_count == next_count_q);

  // Each rise is written or counted within two cycles, and nothing else is
  a_edges_accounted :
  assert property (@(posedge clk)
    !rst_n || !steady_q || dropped == '1 || backlog == '0 ||
      (backlog == 1'b1 && (rise_last_q || rise_before_q)));

  // Four samples of a cleared enable stop the tagger
  a_quiet_disabled :
  assert property (@(posedge clk) !rst_n || disabled_q != '1 || !(fifo_valid || drop));

endmodule
