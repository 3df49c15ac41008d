// ============================================================================
// kg_cmdq_record_fifo_checker.sv : assertions on the status record FIFO
// ============================================================================

module kg_cmdq_record_fifo_checker #(
    parameter  int WIDTH       = 128,
    parameter  int DEPTH       = 256,
    localparam int COUNT_W     = $clog2(DEPTH + 1),
    localparam int ADDR_W      = $clog2(DEPTH),
    localparam int OUT_DEPTH   = 2,
    localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic               wr_valid,
    input logic [  WIDTH-1:0] wr_data,
    input logic               rd_valid,
    input logic               rd_ready,
    input logic [  WIDTH-1:0] rd_data,
    input logic [COUNT_W-1:0] count,

    input logic                   bypass,
    input logic                   ram_write,
    input logic                   ram_read,
    input logic                   out_write,
    input logic                   out_ready,
    input logic [OUT_COUNT_W-1:0] out_count,
    input logic [    COUNT_W-1:0] stored_q,
    input logic                   read_pending_q
);

  logic pop;

  assign pop = rd_valid && rd_ready;

  // ==========================================================================
  // Occupancy
  // ==========================================================================

  // The writer holds the level at DEPTH, so a write always has a free word
  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> count != COUNT_W'(DEPTH));

  a_count_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      count == stored_q + COUNT_W'(read_pending_q) + COUNT_W'(out_count) && count <= COUNT_W'(DEPTH));

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_write |-> out_ready);

  a_read_stored :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> stored_q != '0);

  a_bypass_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      bypass |-> stored_q == '0 && !read_pending_q && !ram_write);

  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid == (out_count != '0));

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_data
  ));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {wr_valid, rd_valid, count, stored_q, read_pending_q, out_count, ram_read, ram_write}
  ));

  a_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> !$isunknown(rd_data));

  // ==========================================================================
  // Order
  // ==========================================================================

  // Words leave in the order written, each once
  logic [WIDTH-1:0] written[DEPTH];
  logic [ADDR_W-1:0] write_index;
  logic [ADDR_W-1:0] read_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index  <= '0;
    end else begin
      if (wr_valid) begin
        written[write_index] <= wr_data;
        write_index          <= write_index + 1'b1;
      end
      if (pop) begin
        read_index <= read_index + 1'b1;
      end
    end
  end

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> rd_data == written[read_index]);

  c_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) bypass);

  c_ram_full_stream :
  cover property (@(posedge clk) disable iff (!rst_n) ram_read && out_write && pop);

endmodule
