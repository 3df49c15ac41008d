# ============================================================================
# kg_fifo.sby : order, count and throughput of kg_fifo
# ============================================================================

[tasks]
depth2_prove  depth2 prove
depth3_prove  depth3 prove
depth4_prove  depth4 prove
depth4_cover  depth4 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
depth2: read_slang --top kg_fifo_formal -G DEPTH=2 kg_fifo.sv kg_fifo_formal.sv
depth3: read_slang --top kg_fifo_formal -G DEPTH=3 kg_fifo.sv kg_fifo_formal.sv
depth4: read_slang --top kg_fifo_formal -G DEPTH=4 kg_fifo.sv kg_fifo_formal.sv
prep -top kg_fifo_formal

[files]
rtl/common/kg_fifo.sv
formal/kg_fifo_formal.sv
