// ============================================================================
// kg_cmdq_record_fifo.sv : status record FIFO of the command queue
// ============================================================================

module kg_cmdq_record_fifo #(
    parameter  int WIDTH   = 128,
    parameter  int DEPTH   = 256,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // The writer keeps count of the free words, so a write is never refused
    input logic             wr_valid,
    input logic [WIDTH-1:0] wr_data,

    output logic               rd_valid,
    input  logic               rd_ready,
    output logic [  WIDTH-1:0] rd_data,
    output logic [COUNT_W-1:0] count
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int OUT_DEPTH = 2;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  if (DEPTH < 4 || DEPTH != (1 << ADDR_W)) begin : gen_depth_check
    $error("kg_cmdq_record_fifo: DEPTH must be a power of two, 4 or more");
  end

  logic [     ADDR_W-1:0] write_pointer_q;
  logic [     ADDR_W-1:0] read_pointer_q;
  logic [    COUNT_W-1:0] stored_q;
  logic                   read_pending_q;
  logic [    COUNT_W-1:0] count_q;

  logic                   bypass;
  logic                   ram_write;
  logic                   ram_read;
  logic [      WIDTH-1:0] ram_rdata;
  logic                   out_write;
  logic [      WIDTH-1:0] out_wdata;
  logic                   out_pop;

  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   out_ready;
  logic [OUT_COUNT_W-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Word path
  // ==========================================================================

  // A word goes straight to the output buffer when nothing is stored ahead of
  // it, so an idle FIFO adds no latency. Reads from the RAM are issued only
  // while the buffer has room for them, counting the read in flight.
  assign bypass = wr_valid && stored_q == '0 && !read_pending_q &&
      out_count != OUT_COUNT_W'(OUT_DEPTH);
  assign ram_write = wr_valid && !bypass;
  assign ram_read = stored_q != '0 &&
      (out_count + OUT_COUNT_W'(read_pending_q)) < OUT_COUNT_W'(OUT_DEPTH);

  kg_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) record_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(write_pointer_q),
      .wr_data(wr_data),
      .rd_en  (ram_read),
      .rd_addr(read_pointer_q),
      .rd_data(ram_rdata)
  );

  assign out_write = read_pending_q || bypass;
  assign out_wdata = read_pending_q ? ram_rdata : wr_data;

  kg_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(OUT_DEPTH)
  ) out_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(out_write),
      .wr_ready(out_ready),
      .wr_data (out_wdata),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data),
      .count   (out_count)
  );

  assign out_pop = rd_valid && rd_ready;

  // ==========================================================================
  // Pointers and counts
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      stored_q        <= '0;
      read_pending_q  <= 1'b0;
      count_q         <= '0;
    end else begin
      read_pending_q <= ram_read;
      if (ram_write) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (ram_read) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      if (ram_write && !ram_read) begin
        stored_q <= stored_q + 1'b1;
      end else if (ram_read && !ram_write) begin
        stored_q <= stored_q - 1'b1;
      end
      if (wr_valid && !out_pop) begin
        count_q <= count_q + 1'b1;
      end else if (out_pop && !wr_valid) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  assign count = count_q;

endmodule
