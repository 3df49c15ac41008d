// ============================================================================
// kg_async_fifo.sv : dual-clock FIFO with Gray pointers
// ============================================================================

module kg_async_fifo #(
    parameter int WIDTH      = 16,
    parameter int DEPTH_LOG2 = 3
) (
    // Write side
    input  logic             wr_clk,
    input  logic             wr_rst_n,
    input  logic             wr_clear,
    input  logic             wr_valid,
    output logic             wr_ready,
    input  logic [WIDTH-1:0] wr_data,

    // Read side
    input  logic             rd_clk,
    input  logic             rd_rst_n,
    input  logic             rd_clear,
    output logic             rd_valid,
    input  logic             rd_ready,
    output logic [WIDTH-1:0] rd_data
);

  localparam int DEPTH = 2 ** DEPTH_LOG2;
  localparam int PTR_W = DEPTH_LOG2 + 1;
  localparam logic [PTR_W-1:0] FULL_FLIP = PTR_W'(3) << (PTR_W - 2);

  if (DEPTH_LOG2 < 1) begin : gen_depth_check
    $error("kg_async_fifo: DEPTH_LOG2 must be 1 or more");
  end

  // ==========================================================================
  // Link handshake
  // ==========================================================================

  // A reset of either side alone empties the FIFO on both sides before any
  // new transfer. The reset side raises its request, the other side stops,
  // clears its pointers and acknowledges, and the request falls once the
  // reset side has cleared its own pointers. A side runs only while both
  // requests and both acknowledges are low. Every level is held until the
  // other side has answered it, so no reset pulse is missed however short,
  // and neither side can wait on the other forever.
  //
  // The published Gray pointer of a side in reset is held until the other
  // side has stopped, because the other side may still be comparing against
  // it. A word offered to a running side shortly after the other side's
  // reset began is accepted and then lost with the flush, and a read side
  // may still deliver words written before a write reset until it stops.

  function automatic logic [PTR_W-1:0] bin_to_gray(input logic [PTR_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  // ==========================================================================
  // Storage
  // ==========================================================================

  logic [WIDTH-1:0] storage_q     [DEPTH];
  logic             wr_req_q;
  logic             wr_ack_q;
  logic             rd_req_q;
  logic             rd_ack_q;
  logic [PTR_W-1:0] rd_gray_q;

  // ==========================================================================
  // Write side
  // ==========================================================================

  logic [      1:0] rd_link_sync;
  logic             rd_req_sync;
  logic             rd_ack_sync;
  logic             wr_run;
  logic             wr_link_clear;
  logic             wr_cleared_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] wr_gray_q;
  logic [PTR_W-1:0] rd_gray_sync;
  logic             wr_full;
  logic             wr_push;
  logic [PTR_W-1:0] wr_ptr_next;

  // Request and acknowledge change together only when a side enters reset.
  // A torn sample of the pair can then let this side run for one cycle, which
  // is harmless because the side in reset still publishes its old pointer.
  kg_sync2 #(
      .WIDTH(2)
  ) rd_link_sync_inst (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    ({rd_req_q, rd_ack_q}),
      .q    (rd_link_sync)
  );

  kg_sync2 #(
      .WIDTH(PTR_W)
  ) rd_gray_sync_inst (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (rd_gray_q),
      .q    (rd_gray_sync)
  );

  assign rd_req_sync   = rd_link_sync[1];
  assign rd_ack_sync   = rd_link_sync[0];
  assign wr_run        = !wr_req_q && !wr_ack_q && !rd_req_sync && !rd_ack_sync;
  assign wr_link_clear = !wr_run && (rd_req_sync || rd_ack_sync);

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_req_q     <= 1'b1;
      wr_ack_q     <= 1'b0;
      wr_cleared_q <= 1'b0;
    end else begin
      wr_ack_q <= rd_req_sync;
      if (wr_link_clear) begin
        wr_cleared_q <= 1'b1;
      end
      if (wr_req_q && rd_ack_sync && wr_cleared_q) begin
        wr_req_q <= 1'b0;
      end
    end
  end

  assign wr_full     = (wr_gray_q == (rd_gray_sync ^ FULL_FLIP));
  assign wr_ready    = wr_rst_n && wr_run && !wr_full;
  assign wr_push     = wr_valid && wr_ready;
  assign wr_ptr_next = wr_ptr_q + 1'b1;

  always_ff @(posedge wr_clk) begin
    if (wr_push) begin
      storage_q[wr_ptr_q[DEPTH_LOG2-1:0]] <= wr_data;
    end
  end

  // wr_clear and rd_clear zero one side's pointers at once, with no link
  // handshake. The other side must be idle and must neither read nor write
  // until the zeroed pointer has passed its synchronizer (three of its own
  // cycles), or it will see a torn pointer and lose or invent words.
  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_ptr_q <= '0;
    end else if (wr_clear || wr_link_clear) begin
      wr_ptr_q <= '0;
    end else if (wr_push) begin
      wr_ptr_q <= wr_ptr_next;
    end
  end

  always_ff @(posedge wr_clk) begin
    if (wr_rst_n && (wr_clear || wr_link_clear)) begin
      wr_gray_q <= '0;
    end else if (wr_push) begin
      wr_gray_q <= bin_to_gray(wr_ptr_next);
    end
  end

  // ==========================================================================
  // Read side
  // ==========================================================================

  logic [      1:0] wr_link_sync;
  logic             wr_req_sync;
  logic             wr_ack_sync;
  logic             rd_run;
  logic             rd_link_clear;
  logic             rd_cleared_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [PTR_W-1:0] wr_gray_sync;
  logic             rd_empty;
  logic             rd_pop;
  logic [PTR_W-1:0] rd_ptr_next;

  kg_sync2 #(
      .WIDTH(2)
  ) wr_link_sync_inst (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    ({wr_req_q, wr_ack_q}),
      .q    (wr_link_sync)
  );

  kg_sync2 #(
      .WIDTH(PTR_W)
  ) wr_gray_sync_inst (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_gray_q),
      .q    (wr_gray_sync)
  );

  assign wr_req_sync   = wr_link_sync[1];
  assign wr_ack_sync   = wr_link_sync[0];
  assign rd_run        = !rd_req_q && !rd_ack_q && !wr_req_sync && !wr_ack_sync;
  assign rd_link_clear = !rd_run && (wr_req_sync || wr_ack_sync);

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_req_q     <= 1'b1;
      rd_ack_q     <= 1'b0;
      rd_cleared_q <= 1'b0;
    end else begin
      rd_ack_q <= wr_req_sync;
      if (rd_link_clear) begin
        rd_cleared_q <= 1'b1;
      end
      if (rd_req_q && wr_ack_sync && rd_cleared_q) begin
        rd_req_q <= 1'b0;
      end
    end
  end

  assign rd_empty    = (rd_gray_q == wr_gray_sync);
  assign rd_valid    = rd_rst_n && rd_run && !rd_empty;
  assign rd_data     = storage_q[rd_ptr_q[DEPTH_LOG2-1:0]];
  assign rd_pop      = rd_valid && rd_ready;
  assign rd_ptr_next = rd_ptr_q + 1'b1;

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_ptr_q <= '0;
    end else if (rd_clear || rd_link_clear) begin
      rd_ptr_q <= '0;
    end else if (rd_pop) begin
      rd_ptr_q <= rd_ptr_next;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (rd_rst_n && (rd_clear || rd_link_clear)) begin
      rd_gray_q <= '0;
    end else if (rd_pop) begin
      rd_gray_q <= bin_to_gray(rd_ptr_next);
    end
  end

endmodule
