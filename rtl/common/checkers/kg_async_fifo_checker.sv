// ============================================================================
// kg_async_fifo_checker.sv : assertions for kg_async_fifo
// ============================================================================

module kg_async_fifo_checker #(
    parameter int WIDTH      = 16,
    parameter int DEPTH_LOG2 = 3
) (
    // Ports of the FIFO
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_clear,
    input logic             wr_valid,
    input logic             wr_ready,
    input logic [WIDTH-1:0] wr_data,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_clear,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic [WIDTH-1:0] rd_data,

    // Internal pointers and link state
    input logic [DEPTH_LOG2:0] wr_ptr_q,
    input logic [DEPTH_LOG2:0] wr_gray_q,
    input logic [DEPTH_LOG2:0] rd_gray_sync,
    input logic                wr_run,
    input logic [DEPTH_LOG2:0] rd_ptr_q,
    input logic [DEPTH_LOG2:0] rd_gray_q,
    input logic [DEPTH_LOG2:0] wr_gray_sync,
    input logic                rd_run
);

  localparam int DEPTH = 2 ** DEPTH_LOG2;
  localparam int PTR_W = DEPTH_LOG2 + 1;

  function automatic logic [PTR_W-1:0] gray_to_bin(input logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] value;
    value[PTR_W-1] = gray[PTR_W-1];
    for (int bit_index = PTR_W - 2; bit_index >= 0; bit_index--) begin
      value[bit_index] = value[bit_index+1] ^ gray[bit_index];
    end
    return value;
  endfunction

  logic [PTR_W-1:0] wr_occupancy;
  logic [PTR_W-1:0] rd_occupancy;

  assign wr_occupancy = wr_ptr_q - gray_to_bin(rd_gray_sync);
  assign rd_occupancy = gray_to_bin(wr_gray_sync) - rd_ptr_q;

  // ==========================================================================
  // Clear window
  // ==========================================================================

  // After wr_clear or rd_clear the other side sees a torn pointer until the
  // zeroed one has passed its synchronizer, and the two pointers disagree
  // until both sides have cleared. The user keeps both sides idle then, so
  // the occupancy and hold checks pause on each side from its first clear
  // until the clears of both sides have been seen there, and six cycles
  // more.
  localparam int SETTLE_CYCLES = 6;

  logic       wr_clear_toggle;
  logic       rd_clear_toggle;
  logic [2:0] wr_toggle_sync;
  logic [2:0] rd_toggle_sync;
  logic       wr_sees_rd_clear;
  logic       rd_sees_wr_clear;
  logic [3:0] wr_settle_count;
  logic [3:0] rd_settle_count;
  logic [3:0] wr_clear_balance;
  logic [3:0] rd_clear_balance;
  logic       wr_settling;
  logic       rd_settling;

  assign wr_sees_rd_clear = (rd_toggle_sync[2] != rd_toggle_sync[1]);
  assign rd_sees_wr_clear = (wr_toggle_sync[2] != wr_toggle_sync[1]);

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_clear_toggle  <= 1'b0;
      rd_toggle_sync   <= '0;
      wr_settle_count  <= '0;
      wr_clear_balance <= '0;
    end else begin
      wr_clear_toggle  <= wr_clear_toggle ^ wr_clear;
      rd_toggle_sync   <= {rd_toggle_sync[1:0], rd_clear_toggle};
      wr_clear_balance <= wr_clear_balance + 4'(wr_clear) - 4'(wr_sees_rd_clear);
      if (wr_clear || wr_sees_rd_clear) begin
        wr_settle_count <= 4'(SETTLE_CYCLES);
      end else if (wr_settle_count != '0) begin
        wr_settle_count <= wr_settle_count - 1'b1;
      end
    end
  end

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_clear_toggle  <= 1'b0;
      wr_toggle_sync   <= '0;
      rd_settle_count  <= '0;
      rd_clear_balance <= '0;
    end else begin
      rd_clear_toggle  <= rd_clear_toggle ^ rd_clear;
      wr_toggle_sync   <= {wr_toggle_sync[1:0], wr_clear_toggle};
      rd_clear_balance <= rd_clear_balance + 4'(rd_clear) - 4'(rd_sees_wr_clear);
      if (rd_clear || rd_sees_wr_clear) begin
        rd_settle_count <= 4'(SETTLE_CYCLES);
      end else if (rd_settle_count != '0) begin
        rd_settle_count <= rd_settle_count - 1'b1;
      end
    end
  end

  assign wr_settling = (wr_settle_count != '0) || (wr_clear_balance != '0);
  assign rd_settling = (rd_settle_count != '0) || (rd_clear_balance != '0);

  // Checks pause on the sampled reset, so the edge that ends a reset is not
  // judged on values from inside it.
  logic wr_in_reset;
  logic rd_in_reset;
  logic wr_paused;
  logic rd_paused;

  assign wr_in_reset = !wr_rst_n;
  assign rd_in_reset = !rd_rst_n;
  assign wr_paused   = !wr_rst_n || wr_clear || wr_settling;
  assign rd_paused   = !rd_rst_n || rd_clear || rd_settling;

  // verilog_format: in_reset

  // ==========================================================================
  // Write side
  // ==========================================================================

  a_wr_reset_blocks :
  assert property (@(posedge wr_clk) !wr_rst_n |-> !wr_ready);

  a_wr_known :
  assert property (@(posedge wr_clk) disable iff ($sampled(wr_in_reset)) !$isunknown(wr_ready));

  a_wr_held :
  assert property (@(posedge wr_clk) disable iff ($sampled(
      wr_in_reset
  )) wr_rst_n && wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_data
  ));

  a_wr_no_overflow :
  assert property (@(posedge wr_clk) disable iff ($sampled(
      wr_paused
  )) wr_run |-> int'(wr_occupancy) <= DEPTH);

  a_wr_clear_zeroes :
  assert property (@(posedge wr_clk) disable iff ($sampled(
      wr_in_reset
  )) wr_clear |=> wr_ptr_q == '0);

  a_wr_gray_step :
  assert property (@(posedge wr_clk) disable iff ($sampled(
      wr_in_reset
  )) $changed(
      wr_gray_q
  ) |-> $onehot(
      wr_gray_q ^ $past(wr_gray_q)
  ) || wr_gray_q == '0);

  // ==========================================================================
  // Read side
  // ==========================================================================

  a_rd_reset_blocks :
  assert property (@(posedge rd_clk) !rd_rst_n |-> !rd_valid);

  a_rd_known :
  assert property (@(posedge rd_clk) disable iff ($sampled(
      rd_in_reset
  )) !$isunknown(
      rd_valid
  ) && (rd_valid -> !$isunknown(
      rd_data
  )));

  // A flush after a write reset may take back a word that was offered
  a_rd_held :
  assert property (@(posedge rd_clk) disable iff ($sampled(
      rd_paused
  )) rd_rst_n && rd_valid && !rd_ready |=> (rd_valid && $stable(
      rd_data
  )) || !rd_run);

  a_rd_no_underflow :
  assert property (@(posedge rd_clk) disable iff ($sampled(
      rd_paused
  )) rd_run |-> int'(rd_occupancy) <= DEPTH && (rd_valid -> rd_occupancy != '0));

  a_rd_clear_zeroes :
  assert property (@(posedge rd_clk) disable iff ($sampled(
      rd_in_reset
  )) rd_clear |=> rd_ptr_q == '0);

  a_rd_gray_step :
  assert property (@(posedge rd_clk) disable iff ($sampled(
      rd_in_reset
  )) $changed(
      rd_gray_q
  ) |-> $onehot(
      rd_gray_q ^ $past(rd_gray_q)
  ) || rd_gray_q == '0);

  // verilog_format: on

  // ==========================================================================
  // Order
  // ==========================================================================

  // Words in flight at a reset or clear of one side may be lost, so the
  // scoreboard runs only from a reset of both sides together until the next
  // reset or clear of either side. A reset of one side is caught on its edge
  // without a clock, because the other clock may be stopped.
  logic [WIDTH-1:0] expected_words     [$];
  logic             order_armed = 1'b0;
  int               expected_count;
  logic [WIDTH-1:0] expected_head;
  logic             wr_push;
  logic             rd_pop;

  assign wr_push = wr_valid && wr_ready;
  assign rd_pop  = rd_valid && rd_ready;

  always @(negedge wr_rst_n or negedge rd_rst_n) begin
    if (wr_rst_n || rd_rst_n) begin
      order_armed = 1'b0;
    end
  end

  always @(posedge wr_clk) begin
    if (!wr_rst_n && !rd_rst_n) begin
      expected_words.delete();
      order_armed = 1'b1;
    end else if (wr_clear) begin
      order_armed = 1'b0;
    end else if (order_armed && wr_push) begin
      expected_words.push_back(wr_data);
    end
  end

  always @(posedge rd_clk) begin
    if (!wr_rst_n && !rd_rst_n) begin
      expected_words.delete();
      order_armed = 1'b1;
    end else if (rd_clear) begin
      order_armed = 1'b0;
    end else if (order_armed && rd_pop && expected_words.size() != 0) begin
      void'(expected_words.pop_front());
    end
  end

  always_comb begin
    expected_count = expected_words.size();
    expected_head  = (expected_words.size() != 0) ? expected_words[0] : '0;
  end

  a_rd_order :
  assert property (@(posedge rd_clk) disable iff (!order_armed || $sampled(
      rd_paused
  )) rd_pop |-> expected_count != 0 && rd_data == expected_head);

  a_wr_order_room :
  assert property (@(posedge wr_clk) disable iff (!order_armed || $sampled(
      wr_paused
  )) wr_push |-> expected_count < DEPTH);

endmodule
