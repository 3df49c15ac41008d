# ============================================================================
# kg_time_event.sby : event tags written, or dropped and counted
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top kg_time_event_formal kg_pkg.sv kg_time_pkg.sv kg_sync2.sv kg_time_event.sv kg_time_event_drop_checker.sv kg_time_event_formal.sv
prep -top kg_time_event_formal

[files]
rtl/common/kg_pkg.sv
rtl/time/kg_time_pkg.sv
rtl/common/kg_sync2.sv
rtl/time/kg_time_event.sv
dv/checkers/kg_time_event_drop_checker.sv
formal/kg_time_event_formal.sv
