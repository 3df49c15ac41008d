// ============================================================================
// kg_dma_bind.sv : binds the DMA checker
// ============================================================================

bind kg_dma kg_dma_checker u_dma_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .awvalid    (axi.awvalid),
    .awready    (axi.awready),
    .awid       (axi.awid),
    .awaddr     (axi.awaddr),
    .awlen      (axi.awlen),
    .awsize     (axi.awsize),
    .awburst    (axi.awburst),
    .wvalid     (axi.wvalid),
    .wready     (axi.wready),
    .wdata      (axi.wdata),
    .wstrb      (axi.wstrb),
    .wlast      (axi.wlast),
    .bvalid     (axi.bvalid),
    .bready     (axi.bready),
    .bid        (axi.bid),
    .bresp      (axi.bresp),
    .arvalid    (axi.arvalid),
    .arready    (axi.arready),
    .arid       (axi.arid),
    .araddr     (axi.araddr),
    .arlen      (axi.arlen),
    .arsize     (axi.arsize),
    .arburst    (axi.arburst),
    .rvalid     (axi.rvalid),
    .rready     (axi.rready),
    .rid        (axi.rid),
    .rlast      (axi.rlast),
    .ring_cfg   (ring_cfg),
    .ring_status(ring_status),
    .granted    (granted),
    .load_busy  (load_busy)
);
