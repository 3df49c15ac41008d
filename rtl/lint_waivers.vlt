// ----------------------------------------------------------------------------
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// ----------------------------------------------------------------------------
`verilator_config

// Package constants
// The package holds the constants of every unit, so a unit linted on its own
// reads only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/kg_pkg.sv"
