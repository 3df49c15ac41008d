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

bind kg_cmdq kg_cmdq_cover cmdq_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .records_valid(records.valid),
    .records_ready(records.ready),
    .records_data (records.data)
);

// The edge is a dispatch decision whose block is LAG_INTACT behind the
// newest, taken from the decision stage of the dispatcher
bind kg_sched kg_sched_cover #(
    .NUM_ENGINES(NUM_ENGINES)
) sched_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .dispatch_valid(dispatch_inst.out_valid),
    .dispatch_ready(dispatch_inst.dispatch_ready),
    .window_edge   (dispatch_inst.e_valid_q && dispatch_inst.complete && !dispatch_inst.overrun &&
                    dispatch_inst.intact_low == 3'(LAG_INTACT)),
    .ring_valid    (ring_valid),
    .ring_ready    (ring_ready),
    .ring_data     (ring_data)
);

bind kg_corr kg_corr_cover #(
    .NUM_LANES(NUM_LANES)
) corr_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .dumps_valid        (dumps.valid),
    .dumps_ready        (dumps.ready),
    .dumps_data         (dumps.data),
    .dispatch_valid     (dispatch.valid),
    .dispatch_ready     (dispatch.ready),
    .dispatch_block     (dispatch.block),
    .dispatch_tic_sample(dispatch.tic_sample),
    .dispatch_tic_valid (dispatch.tic_valid),
    .slot_check_valid   (reader.check_valid_q),
    .slot_check_intact  (reader.check_intact_q)
);

bind kg_regs_irq kg_interrupt_cover interrupt_cover (
    .clk    (clk),
    .rst_n  (rst_n),
    .status (status_q),
    .clear  (clear),
    .mask   (mask),
    .outputs({irq_error, irq_time, irq_acq, irq_ring})
);

bind kg_ingest_timebase kg_clock_stop_cover clock_stop_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .watch        (watch_q),
    .sample_valid (sample_valid),
    .sample_enable(sample_enable),
    .stop_timeout (stop_timeout),
    .remaining    (remaining_q),
    .expired      (expired),
    .clock_lost   (clock_lost)
);

bind kg_time kg_tic_cover tic_cover (
    .clk          (core_clk),
    .rst_n        (core_rst_n),
    .set_valid    (tic_inst.set_valid),
    .set_from_arm (tic_inst.source_q),
    .periodic     (tic_inst.periodic),
    .refuse       (tic_inst.refuse),
    .full         (tic_inst.full),
    .records_valid(records.valid),
    .records_ready(records.ready),
    .records_data (records.data)
);

bind kg_acq_control_path kg_acq_job_cover #(
    .FFT_MAX_POINTS(FFT_MAX_POINTS)
) acq_job_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .job_done(job_done),
    .job     (job),
    .status  (final_status)
);

bind kg_top kg_reset_cover reset_cover (
    .core_clk  (core_clk),
    .core_rst_n(core_rst_n),
    .adc_rst_n (adc_rst_n),
    .open      (timebase.open),
    .awvalid   (s_axil_awvalid),
    .wvalid    (s_axil_wvalid),
    .bvalid    (s_axil_bvalid),
    .arvalid   (s_axil_arvalid),
    .rvalid    (s_axil_rvalid)
);
