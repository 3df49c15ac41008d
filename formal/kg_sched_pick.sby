# ============================================================================
# kg_sched_pick.sby : single ownership and fairness of the channel pick
# ============================================================================

[tasks]
ownership_prove  prove ownership
fairness_prove   prove fairness
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
ownership: read_slang --top kg_sched_pick_formal -G NUM_CHANNELS=16 -G NUM_ENGINES=4 kg_sched_pick.sv kg_sched_pick_formal.sv
fairness: read_slang --top kg_sched_pick_formal -G NUM_CHANNELS=16 -G NUM_ENGINES=4 -G FAIRNESS=1 kg_sched_pick.sv kg_sched_pick_formal.sv
cover: read_slang --top kg_sched_pick_formal -G NUM_CHANNELS=16 -G NUM_ENGINES=4 kg_sched_pick.sv kg_sched_pick_formal.sv
prep -top kg_sched_pick_formal
memory_map

[files]
rtl/sched/kg_sched_pick.sv
formal/kg_sched_pick_formal.sv
