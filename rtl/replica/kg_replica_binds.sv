// ============================================================================
// kg_replica_binds.sv : checker binding for the replica generator
// ============================================================================

bind kg_replica_source kg_replica_checker #(
    .SEGMENTS(SEGMENTS),
    .COUNT_W (QUEUE_COUNT_W),
    .SHIFTS  (SHIFTS),
    .QUEUE   (QUEUE)
) replica_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .load       (load),
    .memory     (memory && active_q),
    .read_index (read_index_q),
    .read_select(read_select_q),
    .free_ready ((allocated_q < 2'(SEGMENTS)) && segment_ready_q[alloc_index_q]),
    .start_held (load_position_q == load_position),
    .count      (count_q),
    .take_select(take_select)
);

bind kg_replica_window kg_replica_window_checker #(
    .SHIFTS(SHIFTS)
) window_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .load       (load),
    .source_load(source_load_q),
    .all_arrived((state_q == WINDOW_SECONDARY) && (secondary_arrived_q == 2'b11)),
    .filling    (state_q == WINDOW_FILL),
    .ready      (ready),
    .shift      (shift),
    .advance    (advance)
);
