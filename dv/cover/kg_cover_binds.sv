// ============================================================================
// kg_cover_binds.sv : binds the cover modules for the coverage run
// ============================================================================

bind kg_dma kg_dma_cover #(
    .ID_W(AXI_ID_W)
) dma_cover (
    .clk(clk),
    .rst_n(rst_n),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .awid(axi.awid),
    .bvalid(axi.bvalid),
    .bready(axi.bready),
    .bid(axi.bid),
    .bresp(axi.bresp),
    .arvalid(axi.arvalid),
    .arready(axi.arready),
    .rvalid(axi.rvalid),
    .rready(axi.rready),
    .rlast(axi.rlast),
    .rresp(axi.rresp),
    .record_valid({
      snapshot_records.valid, acq_records.valid, measure_records.valid, dump_records.valid
    }),
    .record_ready({
      snapshot_records.ready, acq_records.ready, measure_records.ready, dump_records.ready
    }),
    .record_kind({
      snapshot_records.data[3:0],
      acq_records.data[3:0],
      measure_records.data[3:0],
      dump_records.data[3:0]
    }),
    .ring_full({ring_status[3].full, ring_status[2].full, ring_status[1].full, ring_status[0].full})
);

bind kg_dfe_halfband kg_halfband_cover halfband_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .saturate(layer_valid_q[LAYERS-1] && (shifted > OUT_MAX || shifted < OUT_MIN))
);

bind kg_mitig_blanker kg_blanker_cover blanker_cover (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (stage3_valid),
    .enable (enable_setting),
    .exceed (exceed),
    .holding(holding)
);

bind kg_mitig_requant kg_requant_cover requant_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .adapt   (adapt_pending),
    .adaptive(adaptive_setting),
    .too_many(too_many),
    .too_few (too_few)
);
