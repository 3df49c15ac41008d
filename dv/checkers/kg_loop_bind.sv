// ============================================================================
// kg_loop_bind.sv : binds the loop record order checker
// ============================================================================

bind kg_loop kg_loop_order_checker #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .SLOTS       (SLOTS),
    .LIMIT       (DISC_LATENCY + FILTER_LATENCY + 4)
) order_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .dumps_valid  (dumps.valid),
    .dumps_ready  (dumps.ready),
    .dumps_data   (dumps.data),
    .dumps_side   (dumps.side),
    .ring_valid   (ring.valid),
    .ring_ready   (ring.ready),
    .ring_data    (ring.data),
    .stage_valid  (stage.valid),
    .stage_ready  (stage.ready),
    .stage_channel(stage.channel)
);
