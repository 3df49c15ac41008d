// ============================================================================
// kg_acq_search_binds.sv : checker binds of the search path
// ============================================================================

bind kg_acq_accum kg_acq_accum_checker accum_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .state     (state_q),
    .take      (take),
    .advance   (advance),
    .in_valid  (in_valid),
    .in_first  (in_first),
    .in_last   (in_last),
    .pair_q    (pair_q),
    .pair_now  (pair_now),
    .pair_last (pair_last_q),
    .bank_read (bank_read),
    .bank_write(bank_write),
    .item_valid(item_valid)
);

bind kg_acq_peak kg_acq_peak_checker peak_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .item_valid     (item_valid),
    .item_peak      (item.peak),
    .item_scan      (item.scan),
    .item_first     (item.pass_first),
    .candidate_valid(candidate_valid_q),
    .candidate_last (candidate_last_q),
    .delay_valid    (delay_valid_q[0]),
    .delay_first    (delay_q[0].first),
    .result_done    (finish_step_q[2]),
    .result_room    (result_room),
    .bin_valid      (bin_valid),
    .bin_ready      (bin_ready),
    .summary_valid  (summary_valid),
    .summary_ready  (summary_ready)
);

bind kg_acq_cache kg_acq_cache_checker cache_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .read_enable (read_enable),
    .write_enable(write_enable),
    .build_begin (build_begin),
    .build_end   (build_end),
    .slot_exists (slot_exists)
);

bind kg_acq_spectrum kg_acq_spectrum_checker spectrum_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .take          (take),
    .first         (spectrum.first),
    .last          (spectrum.last),
    .odd           (cycle_now[0]),
    .read_enable   (read_enable),
    .frame_exponent(spectrum.exponent),
    .slot_exponent (slot_exponent)
);

bind kg_acq_replica kg_acq_replica_checker replica_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .stream         (stream),
    .memory         (memory_q),
    .step           (step),
    .head_present   (held_q != '0),
    .word_change    (word_change),
    .request        (request),
    .request_ready  (codemem.req_ready),
    .request_address(codemem.req_addr)
);

bind kg_acq_doppler kg_acq_doppler_checker doppler_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (samples.valid),
    .first (samples.first),
    .last  (samples.last),
    .sample(samples.sample)
);

bind kg_acq_power kg_acq_power_checker power_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (frame.valid),
    .exponent(frame.exponent)
);
