# ============================================================================
# kg_sched_dump_queue.sby : order, loss and fairness of the dump queue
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
read_slang --top kg_sched_dump_queue_formal -G SOURCES=3 -G DEPTH=2 -G WIDTH=2 kg_pkg.sv kg_sched_pkg.sv kg_fifo.sv kg_sched_dump_queue.sv kg_sched_dump_queue_order_checker.sv kg_sched_dump_queue_formal.sv
prep -top kg_sched_dump_queue_formal
memory_map

[files]
rtl/common/kg_pkg.sv
rtl/sched/kg_sched_pkg.sv
rtl/common/kg_fifo.sv
rtl/sched/kg_sched_dump_queue.sv
dv/checkers/kg_sched_dump_queue_order_checker.sv
formal/kg_sched_dump_queue_formal.sv
