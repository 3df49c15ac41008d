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

// Units not built yet
// The loop, acquisition and time units are absent from kg_top, so the
// signals toward them are not read. Each line goes when its unit joins the
// top.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kg_top.sv" -match "*'time_command'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kg_top.sv" -match "*'time_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kg_top.sv" -match "*'snapshot_load_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kg_top.sv" -match "*'mitig_window_done'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kg_top.sv" -match "*'event_in'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kg_top.sv" -match "*'doppler_list'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kg_top.sv" -match "*'bandwidth_table'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kg_top.sv" -match "*'adc_count*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kg_top.sv" -match "*'acq_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/kg_if_loop_stage.sv" -match "*'ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/kg_if_record.sv" -match "*'ready'*"

// Write-back TIC flag
// The scheduler learns of TIC latches from the records, so the flag is not
// read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/kg_if_writeback.sv" -match "*'tic_latched'*"

// Raw sample start flag
// The front end restarts on the timebase pulse. The flag is kept for the
// raw capture of the acquisition engine.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/kg_if_raw_sample.sv" -match "*'first'*"

// Reserved command bits
// Bits [23:15] of command word 0 are reserved and ignored by the queue.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/kg_if_command.sv" -match "*'req_command'*"

// Channel numbers in small builds
// Channel numbers are seven bits in every build. A build of fewer channels
// indexes its context RAMs with the low bits only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/kg_sched.sv" -match "*Bits of signal are not used: '*channel'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/kg_if_loop_stage.sv" -match "*Bits of signal are not used: 'channel'*"
