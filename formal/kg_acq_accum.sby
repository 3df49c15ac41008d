# ============================================================================
# kg_acq_accum.sby : one port per accumulator bank in every cycle
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top kg_acq_accum_formal -G FFT_MAX_POINTS=16 kg_pkg.sv kg_acq_accum_pkg.sv kg_ram_sp.sv kg_acq_accum.sv kg_acq_accum_formal.sv
prep -top kg_acq_accum_formal
memory_map

[files]
rtl/common/kg_pkg.sv
rtl/acq/kg_acq_accum_pkg.sv
rtl/common/kg_ram_sp.sv
rtl/acq/kg_acq_accum.sv
formal/kg_acq_accum_formal.sv
