// ============================================================================
// kg_fifo_checker.sv : assertions for kg_fifo
// ============================================================================

module kg_fifo_checker #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       wr_valid,
    input logic                       wr_ready,
    input logic [          WIDTH-1:0] wr_data,
    input logic                       rd_valid,
    input logic                       rd_ready,
    input logic [          WIDTH-1:0] rd_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  logic push;
  logic pop;

  assign push = wr_valid && wr_ready;
  assign pop  = rd_valid && rd_ready;

  // Checks pause on the sampled reset, so the edge that ends a reset is not
  // judged on values from inside it. A reset taken from a register copy is
  // unknown, or random in a two-state run, before the first edge, so the
  // checks also wait until a reset has been seen.
  logic in_reset;
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      reset_seen <= 1'b1;
    end
  end

  assign in_reset = rst_n !== 1'b1 || !reset_seen;

  // verilog_format: in_reset

  // ==========================================================================
  // Ports
  // ==========================================================================

  a_reset_blocks_ports :
  assert property (@(posedge clk) !rst_n |-> !wr_ready && !rd_valid);

  a_known_outputs :
  assert property (@(posedge clk) disable iff ($sampled(
      in_reset
  )) !$isunknown(
      {wr_ready, rd_valid, count}
  ));

  a_known_read_data :
  assert property (@(posedge clk) disable iff ($sampled(
      in_reset
  )) rd_valid |-> !$isunknown(
      rd_data
  ));

  a_write_held :
  assert property (@(posedge clk) disable iff ($sampled(
      in_reset
  )) rst_n && wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_data
  ));

  a_read_held :
  assert property (@(posedge clk) disable iff ($sampled(
      in_reset
  )) rst_n && rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_data
  ));

  // ==========================================================================
  // Occupancy
  // ==========================================================================

  a_count_limit :
  assert property (@(posedge clk) disable iff ($sampled(in_reset)) int'(count) <= DEPTH);

  a_ready_matches_count :
  assert property (@(posedge clk) disable iff ($sampled(
      in_reset
  )) wr_ready == (int'(count) < DEPTH) && rd_valid == (count != '0));

  a_count_step :
  assert property (@(posedge clk) disable iff ($sampled(
      in_reset
  )) $past(
      rst_n
  ) |-> int'(count) == int'($past(
      count
  )) + int'($past(
      push
  )) - int'($past(
      pop
  )));

  a_full_throughput :
  assert property (@(posedge clk) disable iff ($sampled(
      in_reset
  )) count != '0 && int'(count) < DEPTH |-> wr_ready && rd_valid);

  // verilog_format: on

  // ==========================================================================
  // Order
  // ==========================================================================

  logic [WIDTH-1:0] expected_words [$];
  int               expected_count;
  logic [WIDTH-1:0] expected_head;

  always @(posedge clk) begin
    if (!rst_n) begin
      expected_words.delete();
    end else begin
      if (pop && expected_words.size() != 0) begin
        void'(expected_words.pop_front());
      end
      if (push) begin
        expected_words.push_back(wr_data);
      end
    end
  end

  always_comb begin
    expected_count = expected_words.size();
    expected_head  = (expected_words.size() != 0) ? expected_words[0] : '0;
  end

  a_no_underflow :
  assert property (@(posedge clk) disable iff ($sampled(in_reset)) pop |-> expected_count != 0);

  a_order :
  assert property (@(posedge clk) disable iff ($sampled(
      in_reset
  )) pop && expected_count != 0 |-> rd_data == expected_head);

  a_no_overflow :
  assert property (@(posedge clk) disable iff ($sampled(
      in_reset
  )) push |-> expected_count - int'(pop) < DEPTH);

  a_count_matches :
  assert property (@(posedge clk) disable iff ($sampled(in_reset)) int'(count) == expected_count);

endmodule
