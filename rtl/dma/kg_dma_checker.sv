// ============================================================================
// kg_dma_checker.sv : AXI manager and ring pointer assertions
// ============================================================================

module kg_dma_checker
  import kg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Write channels
    input logic                  awvalid,
    input logic                  awready,
    input logic [  AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [           7:0] awlen,
    input logic [           2:0] awsize,
    input logic [           1:0] awburst,
    input logic                  wvalid,
    input logic                  wready,
    input logic [    BEAT_W-1:0] wdata,
    input logic [          15:0] wstrb,
    input logic                  wlast,
    input logic                  bvalid,
    input logic                  bready,
    input logic [  AXI_ID_W-1:0] bid,
    input logic [           1:0] bresp,

    // Read channels
    input logic                  arvalid,
    input logic                  arready,
    input logic [  AXI_ID_W-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [           7:0] arlen,
    input logic [           2:0] arsize,
    input logic [           1:0] arburst,
    input logic                  rvalid,
    input logic                  rready,
    input logic [  AXI_ID_W-1:0] rid,
    input logic                  rlast,

    // Rings
    input ring_cfg_t    [RINGS-1:0] ring_cfg,
    input ring_status_t [RINGS-1:0] ring_status,
    input logic         [RINGS-1:0] granted,

    // Loads
    input logic load_busy
);

  localparam int RING_W = $clog2(RINGS);
  localparam int OUTSTANDING_W = 5;
  localparam int SLOT_W = $clog2(OUTSTANDING_MAX);
  localparam logic [2:0] BEAT_SIZE = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int PAGE_BYTES = 4096;

  function automatic int record_log2(input int ring);
    return (ring == int'(RING_SNAPSHOT)) ? $clog2(SNAPSHOT_BEATS * BEAT_BYTES) :
        $clog2(RECORD_BEATS * BEAT_BYTES);
  endfunction

  function automatic logic [7:0] record_length(input int ring);
    return (ring == int'(RING_SNAPSHOT)) ? 8'(SNAPSHOT_BEATS - 1) : 8'(RECORD_BEATS - 1);
  endfunction

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_last_fire;

  assign aw_fire     = awvalid && awready;
  assign w_fire      = wvalid && wready;
  assign b_fire      = bvalid && bready;
  assign ar_fire     = arvalid && arready;
  assign r_last_fire = rvalid && rready && rlast;

  // ==========================================================================
  // Reset behaviour
  // ==========================================================================

  // Checked from the second reset cycle, once the synchronous reset has acted

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !awvalid && !wvalid && !arvalid)
  else $error("kg_dma_checker: valid driven in reset");

  a_reset_drain :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> bready && rready)
  else $error("kg_dma_checker: bready or rready low in reset");

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  // rst_n is in the antecedents because disable iff sees its current value,
  // already high at the last edge of a one-cycle reset, where the sampled
  // valid still comes from before the reset.

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ))
  else $error("kg_dma_checker: AW dropped or changed before awready");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("kg_dma_checker: W dropped or changed before wready");

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ))
  else $error("kg_dma_checker: AR dropped or changed before arready");

  // ==========================================================================
  // Burst shape
  // ==========================================================================

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awlen < 8'(BURST_MAX) && awsize == BEAT_SIZE && awburst == BURST_INCR
      && awaddr[3:0] == 4'd0)
  else $error("kg_dma_checker: bad AW length, size, burst or alignment");

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> 13'(awaddr[11:0]) + 13'({awlen, 4'd0}) + 13'd16 <= 13'(PAGE_BYTES))
  else $error("kg_dma_checker: write burst crosses 4 KB");

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arlen < 8'(BURST_MAX) && arsize == BEAT_SIZE && arburst == BURST_INCR
      && araddr[3:0] == 4'd0 && arid < AXI_ID_W'(2))
  else $error("kg_dma_checker: bad AR length, size, burst, alignment or ID");

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> 13'(araddr[11:0]) + 13'({arlen, 4'd0}) + 13'd16 <= 13'(PAGE_BYTES))
  else $error("kg_dma_checker: read burst crosses 4 KB");

  a_wstrb :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wstrb == '1)
  else $error("kg_dma_checker: partial write strobe");

  // ==========================================================================
  // Grant order against AW and W
  // ==========================================================================

  // Every grant puts one AW and one W burst in flight, in grant order.
  logic [OUTSTANDING_MAX-1:0][RING_W-1:0] grant_ring_q;
  logic [SLOT_W-1:0] grant_tail_q;
  logic [SLOT_W-1:0] aw_head_q;
  logic [SLOT_W-1:0] w_head_q;
  logic [3:0] w_beat_q;
  logic [RING_W-1:0] grant_ring;
  logic [RING_W-1:0] aw_expected_ring;
  logic [RING_W-1:0] w_expected_ring;

  always_comb begin
    grant_ring = '0;
    for (int ring = 0; ring < RINGS; ring++) begin
      if (granted[ring]) begin
        grant_ring = RING_W'(ring);
      end
    end
  end

  assign aw_expected_ring = grant_ring_q[aw_head_q];
  assign w_expected_ring  = grant_ring_q[w_head_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_tail_q <= '0;
      aw_head_q    <= '0;
      w_head_q     <= '0;
      w_beat_q     <= '0;
    end else begin
      if (|granted) begin
        grant_ring_q[grant_tail_q] <= grant_ring;
        grant_tail_q               <= grant_tail_q + SLOT_W'(1);
      end
      if (aw_fire) begin
        aw_head_q <= aw_head_q + SLOT_W'(1);
      end
      if (w_fire) begin
        w_beat_q <= wlast ? 4'd0 : w_beat_q + 4'd1;
        if (wlast) begin
          w_head_q <= w_head_q + SLOT_W'(1);
        end
      end
    end
  end

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(granted))
  else $error("kg_dma_checker: two rings granted in one cycle");

  a_aw_matches_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awid == AXI_ID_W'(aw_expected_ring)
      && awlen == record_length(
      int'(aw_expected_ring)
  ))
  else $error("kg_dma_checker: AW ID or length differs from its record");

  a_wlast_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      wvalid |-> wlast == (8'(w_beat_q) == record_length(
      int'(w_expected_ring)
  )))
  else $error("kg_dma_checker: wlast on the wrong beat");

  // ==========================================================================
  // Outstanding limits
  // ==========================================================================

  logic [OUTSTANDING_W-1:0] writes_q;
  logic [OUTSTANDING_W-1:0] reads_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_q <= '0;
      reads_q  <= '0;
    end else begin
      writes_q <= writes_q + OUTSTANDING_W'(aw_fire) - OUTSTANDING_W'(b_fire);
      reads_q  <= reads_q + OUTSTANDING_W'(ar_fire) - OUTSTANDING_W'(r_last_fire);
    end
  end

  a_writes_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) writes_q <= OUTSTANDING_W'(OUTSTANDING_MAX))
  else $error("kg_dma_checker: more than %0d writes outstanding", OUTSTANDING_MAX);

  a_reads_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) reads_q <= OUTSTANDING_W'(OUTSTANDING_MAX))
  else $error("kg_dma_checker: more than %0d reads outstanding", OUTSTANDING_MAX);

  logic [AXI_ID_W-1:0] read_id_q;

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      read_id_q <= arid;
    end
  end

  a_read_id :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && reads_q != '0 |-> rid == read_id_q)
  else $error("kg_dma_checker: read data with an ID other than the running load's");

  a_no_stray_read :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> load_busy)
  else $error("kg_dma_checker: read issued with no load running");

  // ==========================================================================
  // Ring placement and write pointer
  // ==========================================================================

  for (genvar ring = 0; ring < RINGS; ring++) begin : gen_ring
    localparam int RECORD_LOG2 = record_log2(ring);

    logic                                       legal;
    logic [     RING_PTR_W-1:0]                 mask;
    logic [     RING_PTR_W-1:0]                 step;
    logic [OUTSTANDING_MAX-1:0][RING_PTR_W-1:0] offset_q;
    logic [         SLOT_W-1:0]                 tail_q;
    logic [         SLOT_W-1:0]                 head_q;
    logic                                       mine_aw;
    logic                                       mine_b;
    logic                                       okay;
    logic [     RING_PTR_W-1:0]                 okay_offset;
    logic [                1:0]                 okay_q;
    logic [                1:0][RING_PTR_W-1:0] okay_offset_q;
    logic [     RING_PTR_W-1:0]                 pointer_q;
    logic                                       moved;
    logic [                1:0][           4:0] size_q;
    logic                                       resized;
    logic                                       legal_shown;
    logic [     RING_PTR_W-1:0]                 mask_shown;

    assign legal = ring_cfg[ring].size_log2 >= 5'(RECORD_LOG2)
        && ring_cfg[ring].size_log2 <= 5'(RING_PTR_W);
    assign mask = RING_PTR_W'((64'(1) << ring_cfg[ring].size_log2) - 64'(1));
    assign step = RING_PTR_W'(1 << RECORD_LOG2);
    assign mine_aw = aw_fire && awid == AXI_ID_W'(ring);
    assign mine_b = b_fire && bid == AXI_ID_W'(ring);
    assign okay = mine_b && (bresp == RESP_OKAY || bresp == RESP_EXOKAY);
    assign okay_offset = offset_q[head_q];

    // Past values are kept in flops so every simulator samples them alike.
    // They are reset as the write pointer is, or the first pointer after a
    // one-cycle reset would be compared with the one before it.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        okay_q        <= '0;
        okay_offset_q <= '0;
        pointer_q     <= '0;
      end else begin
        okay_q        <= {okay_q[0], okay};
        okay_offset_q <= {okay_offset_q[0], okay_offset};
        pointer_q     <= ring_status[ring].write_pointer;
      end
    end

    // The pointer shows the size of the cycle before, and it is reduced to a
    // new size two cycles after the size is written.
    always_ff @(posedge clk) begin
      size_q <= {size_q[0], ring_cfg[ring].size_log2};
    end

    assign moved = ring_status[ring].write_pointer != pointer_q;
    assign resized = rst_n && size_q[0] != size_q[1];
    assign legal_shown = size_q[0] >= 5'(RECORD_LOG2) && size_q[0] <= 5'(RING_PTR_W);
    assign mask_shown = RING_PTR_W'((64'(1) << size_q[0]) - 64'(1));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        tail_q <= '0;
        head_q <= '0;
      end else begin
        if (mine_aw) begin
          offset_q[tail_q] <= awaddr[RING_PTR_W-1:0] & mask;
          tail_q           <= tail_q + SLOT_W'(1);
        end
        if (mine_b) begin
          head_q <= head_q + SLOT_W'(1);
        end
      end
    end

    // A record lies inside its ring, aligned to its size, so it never wraps.
    a_record_inside :
    assert property (@(posedge clk) disable iff (!rst_n)
        awvalid && awid == AXI_ID_W'(ring) && legal |->
        (awaddr[AXI_ADDR_W-1:RING_PTR_W] == ring_cfg[ring].base[AXI_ADDR_W-1:RING_PTR_W])
        && ((awaddr[RING_PTR_W-1:0] & ~mask) == (ring_cfg[ring].base[RING_PTR_W-1:0] & ~mask))
        && awaddr[RECORD_LOG2-1:0] == '0)
    else $error("kg_dma_checker: ring %0d record outside its ring or unaligned", ring);

    // The pointer moves one record, two cycles after the OKAY response of
    // the record it passes.
    a_pointer_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        moved && legal && !resized |->
        ring_status[ring].write_pointer == ((pointer_q + step) & mask))
    else $error("kg_dma_checker: ring %0d write pointer moved by other than a record", ring);

    a_pointer_after_okay :
    assert property (@(posedge clk) disable iff (!rst_n)
        moved && !resized |-> okay_q[1] && (okay_offset_q[1] & mask) == pointer_q)
    else $error("kg_dma_checker: ring %0d write pointer passed a record without OKAY", ring);

    // A new size takes the pointer modulo itself, unless a record lands in
    // the same cycle
    a_pointer_resized :
    assert property (@(posedge clk) disable iff (!rst_n)
        moved && legal && resized |->
        ring_status[ring].write_pointer == (pointer_q & mask) ||
        (okay_q[1] && ring_status[ring].write_pointer == ((pointer_q + step) & mask)))
    else $error("kg_dma_checker: ring %0d write pointer not reduced to the new size", ring);

    a_pointer_inside :
    assert property (@(posedge clk) disable iff (!rst_n)
        legal_shown |-> (ring_status[ring].write_pointer & ~mask_shown) == '0)
    else $error("kg_dma_checker: ring %0d write pointer outside its ring", ring);

  end

endmodule
