# ============================================================================
# kg_cmdq_links.sby : entry ownership of the command-queue lists
# ============================================================================

[tasks]
entries4_prove  entries4 prove
entries8_bmc    entries8 bmc
entries8_cover  entries8 cover

[options]
prove: mode prove
prove: depth 12
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
bmc: abc bmc3
cover: smtbmc yices

[script]
entries4: read_slang --top kg_cmdq_links_formal -G ENTRIES=4 -G LISTS=3 kg_cmdq_links.sv kg_cmdq_links_formal.sv
entries8: read_slang --top kg_cmdq_links_formal -G ENTRIES=8 -G LISTS=3 kg_cmdq_links.sv kg_cmdq_links_formal.sv
prep -top kg_cmdq_links_formal
memory_map

[files]
rtl/cmdq/kg_cmdq_links.sv
formal/kg_cmdq_links_formal.sv
