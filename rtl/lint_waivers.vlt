// ----------------------------------------------------------------------------
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// ----------------------------------------------------------------------------
`verilator_config

// Package constants
// The package holds the constants of every unit, so a unit linted on its own
// reads only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/kg_pkg.sv"

// Notch slots
// The adaptive notches pass their input through until they are built, so
// their settings are not read yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mitig/kg_mitig_notch.sv" -match "*Signal is not used: 'enable'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mitig/kg_mitig_notch.sv" -match "*Signal is not used: 'mu_shift'*"

// Code-memory load port
// The DMA only writes the code memory, so the read response of its port is
// not read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/kg_if_codemem.sv" -match "*'rsp_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/kg_if_codemem.sv" -match "*'rsp_rdata'*"
