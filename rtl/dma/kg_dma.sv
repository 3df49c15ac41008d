// ============================================================================
// kg_dma.sv : AXI4 manager for the rings and loads
// ============================================================================

module kg_dma
  import kg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    kg_if_axi.manager axi,

    // Records
    kg_if_record.sink dump_records,
    kg_if_record.sink measure_records,
    kg_if_record.sink acq_records,
    kg_if_record.sink snapshot_records,

    // Rings
    input  ring_cfg_t    [RINGS-1:0] ring_cfg,
    output ring_status_t [RINGS-1:0] ring_status,
    output logic         [RINGS-1:0] ring_progress,
    output logic         [RINGS-1:0] ring_error,
    input  logic         [RINGS-1:0] ring_irq_clear,

    // Loads
    input  load_cfg_t load_cfg,
    input  logic      load_start,
    output logic      load_busy,
    output logic      load_error,

    kg_if_codemem.client codemem_load,

    output logic              snapshot_load_valid,
    input  logic              snapshot_load_ready,
    output logic [      12:0] snapshot_load_word,
    output logic [BEAT_W-1:0] snapshot_load_data
);

  localparam int RING_W = $clog2(RINGS);
  localparam logic [2:0] BEAT_SIZE = 3'd4;  // 16 bytes
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;

  // ==========================================================================
  // Write responses
  // ==========================================================================

  // bready stays high, in reset too, and every response is registered once.
  logic              b_valid_q;
  logic [RING_W-1:0] b_ring_q;
  logic [       1:0] b_response_q;
  logic [ RINGS-1:0] response_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= axi.bvalid && (axi.bid < AXI_ID_W'(RINGS));
    end
    b_ring_q     <= axi.bid[RING_W-1:0];
    b_response_q <= axi.bresp;
  end

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      response_valid[ring] = b_valid_q && (b_ring_q == RING_W'(ring));
    end
  end

  assign axi.bready = 1'b1;

  // ==========================================================================
  // Ring writers
  // ==========================================================================

  logic [RINGS-1:0][           1:0] queued;
  logic [RINGS-1:0]                 issuable;
  logic [RINGS-1:0][AXI_ADDR_W-1:0] head_address;
  logic [      3:0]                 beat;
  logic [RINGS-1:0][    BEAT_W-1:0] beat_data;
  logic [RINGS-1:0]                 head_busy;
  logic [RINGS-1:0]                 head_done;
  logic [RINGS-1:0]                 granted;

  kg_dma_ring #(
      .BEATS(RECORD_BEATS)
  ) dump_ring (
      .clk           (clk),
      .rst_n         (rst_n),
      .record_valid  (dump_records.valid),
      .record_ready  (dump_records.ready),
      .record_data   (dump_records.data),
      .cfg           (ring_cfg[RING_DUMP]),
      .irq_clear     (ring_irq_clear[RING_DUMP]),
      .queued        (queued[RING_DUMP]),
      .issuable      (issuable[RING_DUMP]),
      .head_address  (head_address[RING_DUMP]),
      .beat          (beat[1:0]),
      .beat_data     (beat_data[RING_DUMP]),
      .head_busy     (head_busy[RING_DUMP]),
      .head_done     (head_done[RING_DUMP]),
      .granted       (granted[RING_DUMP]),
      .response_valid(response_valid[RING_DUMP]),
      .response      (b_response_q),
      .status        (ring_status[RING_DUMP]),
      .progress      (ring_progress[RING_DUMP]),
      .error         (ring_error[RING_DUMP])
  );

  kg_dma_ring #(
      .BEATS(RECORD_BEATS)
  ) measure_ring (
      .clk           (clk),
      .rst_n         (rst_n),
      .record_valid  (measure_records.valid),
      .record_ready  (measure_records.ready),
      .record_data   (measure_records.data),
      .cfg           (ring_cfg[RING_MEASURE]),
      .irq_clear     (ring_irq_clear[RING_MEASURE]),
      .queued        (queued[RING_MEASURE]),
      .issuable      (issuable[RING_MEASURE]),
      .head_address  (head_address[RING_MEASURE]),
      .beat          (beat[1:0]),
      .beat_data     (beat_data[RING_MEASURE]),
      .head_busy     (head_busy[RING_MEASURE]),
      .head_done     (head_done[RING_MEASURE]),
      .granted       (granted[RING_MEASURE]),
      .response_valid(response_valid[RING_MEASURE]),
      .response      (b_response_q),
      .status        (ring_status[RING_MEASURE]),
      .progress      (ring_progress[RING_MEASURE]),
      .error         (ring_error[RING_MEASURE])
  );

  kg_dma_ring #(
      .BEATS(RECORD_BEATS)
  ) acq_ring (
      .clk           (clk),
      .rst_n         (rst_n),
      .record_valid  (acq_records.valid),
      .record_ready  (acq_records.ready),
      .record_data   (acq_records.data),
      .cfg           (ring_cfg[RING_ACQ]),
      .irq_clear     (ring_irq_clear[RING_ACQ]),
      .queued        (queued[RING_ACQ]),
      .issuable      (issuable[RING_ACQ]),
      .head_address  (head_address[RING_ACQ]),
      .beat          (beat[1:0]),
      .beat_data     (beat_data[RING_ACQ]),
      .head_busy     (head_busy[RING_ACQ]),
      .head_done     (head_done[RING_ACQ]),
      .granted       (granted[RING_ACQ]),
      .response_valid(response_valid[RING_ACQ]),
      .response      (b_response_q),
      .status        (ring_status[RING_ACQ]),
      .progress      (ring_progress[RING_ACQ]),
      .error         (ring_error[RING_ACQ])
  );

  kg_dma_ring #(
      .BEATS(SNAPSHOT_BEATS)
  ) snapshot_ring (
      .clk           (clk),
      .rst_n         (rst_n),
      .record_valid  (snapshot_records.valid),
      .record_ready  (snapshot_records.ready),
      .record_data   (snapshot_records.data),
      .cfg           (ring_cfg[RING_SNAPSHOT]),
      .irq_clear     (ring_irq_clear[RING_SNAPSHOT]),
      .queued        (queued[RING_SNAPSHOT]),
      .issuable      (issuable[RING_SNAPSHOT]),
      .head_address  (head_address[RING_SNAPSHOT]),
      .beat          (beat),
      .beat_data     (beat_data[RING_SNAPSHOT]),
      .head_busy     (head_busy[RING_SNAPSHOT]),
      .head_done     (head_done[RING_SNAPSHOT]),
      .granted       (granted[RING_SNAPSHOT]),
      .response_valid(response_valid[RING_SNAPSHOT]),
      .response      (b_response_q),
      .status        (ring_status[RING_SNAPSHOT]),
      .progress      (ring_progress[RING_SNAPSHOT]),
      .error         (ring_error[RING_SNAPSHOT])
  );

  // ==========================================================================
  // Write channels
  // ==========================================================================

  logic [RING_W-1:0] aw_ring;
  logic [       3:0] aw_length;

  kg_dma_write write_engine (
      .clk           (clk),
      .rst_n         (rst_n),
      .queued        (queued),
      .issuable      (issuable),
      .head_address  (head_address),
      .beat          (beat),
      .beat_data     (beat_data),
      .head_busy     (head_busy),
      .head_done     (head_done),
      .granted       (granted),
      .aw_valid      (axi.awvalid),
      .aw_ready      (axi.awready),
      .aw_ring       (aw_ring),
      .aw_address    (axi.awaddr),
      .aw_length     (aw_length),
      .w_valid       (axi.wvalid),
      .w_ready       (axi.wready),
      .w_data        (axi.wdata),
      .w_last        (axi.wlast),
      .response_valid(b_valid_q)
  );

  assign axi.awid    = AXI_ID_W'(aw_ring);
  assign axi.awlen   = 8'(aw_length);
  assign axi.awsize  = BEAT_SIZE;
  assign axi.awburst = BURST_INCR;
  assign axi.awlock  = 1'b0;
  assign axi.awcache = CACHE_MODIFIABLE;
  assign axi.awprot  = 3'b000;
  assign axi.awqos   = 4'b0000;
  assign axi.wstrb   = '1;

  // ==========================================================================
  // Loads
  // ==========================================================================

  logic [3:0] ar_length;

  kg_dma_load load_engine (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (load_cfg),
      .start         (load_start),
      .busy          (load_busy),
      .error         (load_error),
      .ar_valid      (axi.arvalid),
      .ar_ready      (axi.arready),
      .ar_id         (axi.arid),
      .ar_address    (axi.araddr),
      .ar_length     (ar_length),
      .r_valid       (axi.rvalid),
      .r_ready       (axi.rready),
      .r_id          (axi.rid),
      .r_data        (axi.rdata),
      .r_response    (axi.rresp),
      .r_last        (axi.rlast),
      .codemem       (codemem_load),
      .snapshot_valid(snapshot_load_valid),
      .snapshot_ready(snapshot_load_ready),
      .snapshot_word (snapshot_load_word),
      .snapshot_data (snapshot_load_data)
  );

  assign axi.arlen   = 8'(ar_length);
  assign axi.arsize  = BEAT_SIZE;
  assign axi.arburst = BURST_INCR;
  assign axi.arlock  = 1'b0;
  assign axi.arcache = CACHE_MODIFIABLE;
  assign axi.arprot  = 3'b000;
  assign axi.arqos   = 4'b0000;

endmodule
