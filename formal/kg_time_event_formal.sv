// ============================================================================
// kg_time_event_formal.sv : proof harness for kg_time_event
// ============================================================================

module kg_time_event_formal
  import kg_pkg::*;
  import kg_time_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               event_in,
    input logic               enable,
    input logic [COUNT_W-1:0] count,
    input logic               count_valid,
    input logic               fifo_ready
);

  // ==========================================================================
  // Start in reset
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Tagger and its properties
  // ==========================================================================

  // The input, the enable, the count and the FIFO's ready are free. The FIFO
  // may be full in any cycle, which covers every fill of the real one.
  logic                    fifo_valid;
  event_tag_t              fifo_data;
  logic       [DROP_W-1:0] dropped;

  kg_time_event dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .event_in   (event_in),
      .enable     (enable),
      .count      (count),
      .count_valid(count_valid),
      .fifo_valid (fifo_valid),
      .fifo_ready (fifo_ready),
      .fifo_data  (fifo_data),
      .dropped    (dropped)
  );

  kg_time_event_drop_checker #(
      .EVENT_NUMBER_W(EVENT_NUMBER_W),
      .DROP_W        (DROP_W)
  ) checker_inst (
      .clk        (clk),
      .rst_n      (rst_n),
      .event_in   (event_in),
      .enable     (enable),
      .count      (count),
      .count_valid(count_valid),
      .fifo_valid (fifo_valid),
      .fifo_ready (fifo_ready),
      .fifo_number(fifo_data.number),
      .fifo_count (fifo_data.count),
      .dropped    (dropped)
  );

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_comb begin
    if (started_q && rst_n) begin
      cover (checker_inst.steady_q && fifo_valid && fifo_data.number == 8'd3 && dropped == 16'd2);
      cover (checker_inst.steady_q && checker_inst.drop && checker_inst.seen_q == 8'd2);
    end
  end

endmodule
