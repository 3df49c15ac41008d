// ============================================================================
// kg_sched_dump_queue_bind.sv : binds the dump queue order checker
// ============================================================================

bind kg_sched_dump_queue kg_sched_dump_queue_order_checker #(
    .SOURCES(SOURCES),
    .DEPTH  (DEPTH),
    .WIDTH  (WIDTH)
) order_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .source_valid(source_valid),
    .source_ready(source_ready),
    .source_data (source_data),
    .ring_valid  (ring_valid),
    .ring_ready  (ring_ready),
    .ring_data   (ring_data)
);
