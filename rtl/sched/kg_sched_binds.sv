// ============================================================================
// kg_sched_binds.sv : checker binding for the scheduler
// ============================================================================

bind kg_sched kg_sched_checker #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_ENGINES (NUM_ENGINES)
) sched_checker (.*);
