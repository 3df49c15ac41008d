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

// Mitigation window pulse
// No unit reads the end of a mitigation window yet, so the pulse is not
// read at the top.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kg_top.sv" -match "*'mitig_window_done'*"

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
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/kg_loop.sv" -match "*Bits of signal are not used: '*channel'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/time/kg_time_pending.sv" -match "*Bits of signal are not used: 'owed_channel'*"

// Write-back boundary flag
// Loop updates are owed when a dump enters the dump queue, so the boundary
// flag of a write-back is not read by the scheduler.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/kg_sched.sv" -match "*'wb_boundary'*"

// Loop engine rounding and shared fields
// Rounding sums drop their low bits, the CORDIC's last stage keeps its y and
// mode unread, the later copies of a C/N0 window keep the whole window, and
// the C/N0 products of 12-bit values fill only the low 25 bits of the
// shared multiplier.
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/kg_loop_pkg.sv" -match "*'sum'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/kg_loop_close.sv" -match "*'scaled_sum'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/kg_loop_close.sv" -match "*'root_window_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/kg_loop_close.sv" -match "*'log_window_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/kg_loop_cordic.sv" -match "*'last'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/kg_loop_cordic.sv" -match "*'phase_sum'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/kg_loop_cn0.sv" -match "*'product'*"

// Loop engine job
// Every unit of the loop engine takes the whole job of a record and reads the
// fields it needs, and the job takes only the leading words of the record.
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/kg_loop_filter.sv" -match "*'job'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/kg_loop_cn0.sv" -match "*'job'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/kg_loop_mode.sv" -match "*'job'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/kg_loop.sv" -match "*'job_record'*"

// The loop decodes only the header and sums of a dump record and the status
// and opcode of a command record, read through their structs. The other
// fields travel on in the stored record.
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/kg_loop.sv" -match "*Bits of signal are not used: 'in_dump'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/kg_loop.sv" -match "*Bits of signal are not used: 'in_command'*"
