// ============================================================================
// kg_ring_binds.sv : checker binding for the sample rings
// ============================================================================

bind kg_ring kg_ring_checker #(.NUM_ENGINES(NUM_ENGINES)) ring_checker (.*);
