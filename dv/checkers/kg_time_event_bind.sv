// ============================================================================
// kg_time_event_bind.sv : binds the event tag checker
// ============================================================================

bind kg_time_event kg_time_event_drop_checker #(
    .EVENT_NUMBER_W($bits(fifo_data.number)),
    .DROP_W        ($bits(dropped))
) drop_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .event_in   (event_in),
    .enable     (enable),
    .count      (count),
    .count_valid(count_valid),
    .fifo_valid (fifo_valid),
    .fifo_ready (fifo_ready),
    .fifo_number(fifo_data.number),
    .fifo_count (fifo_data.count),
    .dropped    (dropped)
);
