// ============================================================================
// kg_common_binds.sv : checker binds for the common wrappers
// ============================================================================

bind kg_fifo kg_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) checker_inst (.*);

bind kg_async_fifo kg_async_fifo_checker #(
    .WIDTH     (WIDTH),
    .DEPTH_LOG2(DEPTH_LOG2)
) checker_inst (.*);

bind kg_cdc_handshake kg_cdc_handshake_checker #(.WIDTH(WIDTH)) checker_inst (.*);
