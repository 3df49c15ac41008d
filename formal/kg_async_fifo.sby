# ============================================================================
# kg_async_fifo.sby : order and Gray pointers of kg_async_fifo
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40
multiclock on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top kg_async_fifo_formal -G DEPTH_LOG2=2 -G WIDTH=2 kg_sync2.sv kg_async_fifo.sv kg_async_fifo_formal.sv
prep -top kg_async_fifo_formal

[files]
rtl/common/kg_sync2.sv
rtl/common/kg_async_fifo.sv
formal/kg_async_fifo_formal.sv
