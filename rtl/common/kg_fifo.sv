// ============================================================================
// kg_fifo.sv : single-clock first-word fall-through FIFO
// ============================================================================

module kg_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       wr_valid,
    output logic                       wr_ready,
    input  logic [          WIDTH-1:0] wr_data,
    output logic                       rd_valid,
    input  logic                       rd_ready,
    output logic [          WIDTH-1:0] rd_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int INDEX_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  if (DEPTH < 2) begin : gen_depth_check
    $error("kg_fifo: DEPTH must be 2 or more");
  end

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [INDEX_W-1:0] wr_index_q;
  logic [INDEX_W-1:0] rd_index_q;
  logic [COUNT_W-1:0] count_q;
  logic push;
  logic pop;
  logic store;

  // Ports
  // Ready depends on the registered count only, so rd_ready has no path to
  // wr_ready. A full FIFO therefore takes no write in the cycle it is read.
  assign wr_ready = rst_n && (count_q != FULL_COUNT);
  assign rd_valid = rst_n && (count_q != '0);
  assign rd_data  = storage_q[rd_index_q];
  assign count    = count_q;
  assign push     = wr_valid && wr_ready;
  assign pop      = rd_valid && rd_ready;

  // Storage
  // No reset term here: a write while the pointers are held in reset is never read
  assign store    = wr_valid && (count_q != FULL_COUNT);

  always_ff @(posedge clk) begin
    if (store) begin
      storage_q[wr_index_q] <= wr_data;
    end
  end

  // Indices and count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_index_q <= '0;
      rd_index_q <= '0;
      count_q    <= '0;
    end else begin
      if (push) begin
        wr_index_q <= (wr_index_q == LAST_INDEX) ? '0 : wr_index_q + 1'b1;
      end
      if (pop) begin
        rd_index_q <= (rd_index_q == LAST_INDEX) ? '0 : rd_index_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

endmodule
