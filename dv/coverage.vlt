// ============================================================================
// coverage.vlt : Verilator settings of the coverage models
// ============================================================================

`verilator_config

// Testbenches and models are not counted. Left instrumented, the top-level
// testbench grows into a single function too large to compile in CI time.
coverage_off -file "dv/top/*"
coverage_off -file "dv/unit/*"
coverage_off -file "dv/model/*"
coverage_off -file "dv/checkers/*"
