// ============================================================================
// kg_cdc_handshake_checker.sv : assertions for kg_cdc_handshake
// ============================================================================

module kg_cdc_handshake_checker #(
    parameter int WIDTH = 32
) (
    // Ports of the crossing
    input logic             src_clk,
    input logic             src_rst_n,
    input logic             src_valid,
    input logic             src_ready,
    input logic [WIDTH-1:0] src_data,
    input logic             dst_clk,
    input logic             dst_rst_n,
    input logic             dst_valid,
    input logic [WIDTH-1:0] dst_data,

    // Internal request, acknowledge and link state
    input logic             src_req_q,
    input logic             src_ack_sync,
    input logic [WIDTH-1:0] src_data_q,
    input logic             src_run,
    input logic             dst_req_sync,
    input logic             dst_ack_q,
    input logic             dst_run
);

  // Checks pause on the sampled reset, so the edge that ends a reset is not
  // judged on values from inside it.
  logic src_in_reset;
  logic dst_in_reset;

  assign src_in_reset = !src_rst_n;
  assign dst_in_reset = !dst_rst_n;

  // verilog_format: in_reset

  // ==========================================================================
  // Source side
  // ==========================================================================

  a_src_reset_blocks :
  assert property (@(posedge src_clk) !src_rst_n |-> !src_ready);

  a_src_known :
  assert property (@(posedge src_clk) disable iff ($sampled(src_in_reset)) !$isunknown(src_ready));

  a_src_held :
  assert property (@(posedge src_clk) disable iff ($sampled(
      src_in_reset
  )) src_rst_n && src_valid && !src_ready |=> src_valid && $stable(
      src_data
  ));

  a_req_rises_after_ack_low :
  assert property (@(posedge src_clk) disable iff ($sampled(
      src_in_reset
  )) $rose(
      src_req_q
  ) |-> $past(
      !src_ack_sync
  ));

  a_req_falls_after_ack :
  assert property (@(posedge src_clk) disable iff ($sampled(
      src_in_reset
  )) $fell(
      src_req_q
  ) |-> $past(
      src_ack_sync
  ) || $past(
      !src_run
  ) || $past(
      src_in_reset
  ));

  a_word_held_under_req :
  assert property (@(posedge src_clk) $past(src_req_q) && src_req_q |-> $stable(src_data_q));

  // ==========================================================================
  // Destination side
  // ==========================================================================

  a_dst_reset_blocks :
  assert property (@(posedge dst_clk) !dst_rst_n |-> !dst_valid);

  a_dst_known :
  assert property (@(posedge dst_clk) disable iff ($sampled(dst_in_reset)) !$isunknown(dst_valid));

  a_ack_rises_after_req :
  assert property (@(posedge dst_clk) disable iff ($sampled(
      dst_in_reset
  )) $rose(
      dst_ack_q
  ) |-> $past(
      dst_req_sync
  ));

  a_ack_falls_after_req_low :
  assert property (@(posedge dst_clk) disable iff ($sampled(
      dst_in_reset
  )) $fell(
      dst_ack_q
  ) |-> $past(
      !dst_req_sync
  ) || $past(
      !dst_run
  ) || $past(
      dst_in_reset
  ));

  a_valid_after_req :
  assert property (@(posedge dst_clk) disable iff ($sampled(
      dst_in_reset
  )) dst_valid |-> $past(
      dst_req_sync
  ) && $past(
      !dst_ack_q
  ) && $past(
      dst_run
  ));

  a_valid_pulse :
  assert property (@(posedge dst_clk) disable iff ($sampled(
      dst_in_reset
  )) dst_rst_n && dst_valid |=> !dst_valid);

  // A word taken in the last cycle before a reset changes the data while the
  // reset hides its pulse
  a_data_held_between_pulses :
  assert property (@(posedge dst_clk) disable iff ($sampled(
      dst_in_reset
  )) dst_rst_n && !dst_valid && !$isunknown(
      $past(dst_data)
  ) |-> dst_data == $past(
      dst_data
  ));

  a_valid_data_known :
  assert property (@(posedge dst_clk) disable iff ($sampled(
      dst_in_reset
  )) dst_valid |-> !$isunknown(
      dst_data
  ));

  // verilog_format: on

  // ==========================================================================
  // One delivery per word
  // ==========================================================================

  // A word in flight at a reset of one side may be lost, so the count runs
  // only from a reset of both sides together until the next reset of either
  // side. A reset of one side is caught on its edge without a clock, because
  // the other clock may be stopped.
  localparam int DELIVERY_EDGES = 4;

  logic                    delivery_armed = 1'b0;
  int unsigned             accepted_words;
  int unsigned             delivered_words;
  logic        [WIDTH-1:0] pending_word;
  int unsigned             wait_edges;
  logic                    src_accept;

  assign src_accept = src_valid && src_ready;

  always @(negedge src_rst_n or negedge dst_rst_n) begin
    if (src_rst_n || dst_rst_n) begin
      delivery_armed = 1'b0;
    end
  end

  always @(posedge src_clk) begin
    if (!src_rst_n && !dst_rst_n) begin
      accepted_words  = 0;
      delivered_words = 0;
      delivery_armed  = 1'b1;
    end else if (delivery_armed && src_accept) begin
      accepted_words++;
      pending_word = src_data;
    end
  end

  always @(posedge dst_clk) begin
    if (!src_rst_n && !dst_rst_n) begin
      accepted_words  = 0;
      delivered_words = 0;
      delivery_armed  = 1'b1;
    end else if (delivery_armed && dst_valid) begin
      delivered_words++;
    end
  end

  always @(posedge dst_clk) begin
    if (!delivery_armed || accepted_words == delivered_words || dst_valid) begin
      wait_edges <= 0;
    end else begin
      wait_edges <= wait_edges + 1;
    end
  end

  a_accept_when_delivered :
  assert property (@(posedge src_clk) disable iff (!delivery_armed || $sampled(
      src_in_reset
  )) src_accept |-> accepted_words == delivered_words);

  a_delivery_once :
  assert property (@(posedge dst_clk) disable iff (!delivery_armed || $sampled(
      dst_in_reset
  )) dst_valid |-> accepted_words == delivered_words + 1 && dst_data == pending_word);

  a_delivery_bound :
  assert property (@(posedge dst_clk) disable iff (!delivery_armed || $sampled(
      dst_in_reset
  )) wait_edges < DELIVERY_EDGES);

endmodule
