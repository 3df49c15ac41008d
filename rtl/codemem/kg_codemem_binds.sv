// ============================================================================
// kg_codemem_binds.sv : checker binding for the code memory
// ============================================================================

bind kg_codemem kg_codemem_checker #(.NUM_CLIENTS(NUM_CLIENTS)) codemem_checker (.*);
