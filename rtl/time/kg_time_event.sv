// ============================================================================
// kg_time_event.sv : event input tagger on the ADC clock
// ============================================================================

module kg_time_event
  import kg_pkg::*;
  import kg_time_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Asynchronous inputs
    input logic event_in,
    input logic enable,

    // Receiver count of the newest sample
    input logic [COUNT_W-1:0] count,
    input logic               count_valid,

    // Tag FIFO write side
    output logic                    fifo_valid,
    input  logic                    fifo_ready,
    output event_tag_t              fifo_data,
    output logic       [DROP_W-1:0] dropped
);

  // ==========================================================================
  // Synchronizers
  // ==========================================================================

  logic event_sync;
  logic enable_sync;

  kg_sync2 #(
      .WIDTH(1)
  ) event_sync_inst (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (event_in),
      .q    (event_sync)
  );

  kg_sync2 #(
      .WIDTH(1)
  ) enable_sync_inst (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (enable),
      .q    (enable_sync)
  );

  // ==========================================================================
  // Rising edge and tag
  // ==========================================================================

  // The input reaches event_sync one edge after the synchronizer first
  // sampled it, so the tag is the count held one edge earlier.
  logic                      level_q;
  logic [       COUNT_W-1:0] count_before_q;
  logic                      count_before_valid_q;
  logic [EVENT_NUMBER_W-1:0] number_q;
  logic [        DROP_W-1:0] dropped_q;
  logic                      edge_taken;

  assign edge_taken = event_sync && !level_q && enable_sync && count_before_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_q              <= 1'b0;
      count_before_q       <= '0;
      count_before_valid_q <= 1'b0;
      number_q             <= '0;
      dropped_q            <= '0;
    end else begin
      level_q              <= event_sync;
      count_before_q       <= count;
      count_before_valid_q <= count_valid;
      if (edge_taken) begin
        number_q <= number_q + 1'b1;
      end
      if (edge_taken && !fifo_ready && (dropped_q != '1)) begin
        dropped_q <= dropped_q + 1'b1;
      end
    end
  end

  // Offered only when the FIFO can take it, so nothing waits
  assign fifo_valid       = edge_taken && fifo_ready;
  assign fifo_data.number = number_q + 1'b1;
  assign fifo_data.count  = count_before_q;
  assign dropped          = dropped_q;

endmodule
