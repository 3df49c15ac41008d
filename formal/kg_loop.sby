# ============================================================================
# kg_loop.sby : record order and stage answers of the loop engine
# ============================================================================

# Records are taken every 32 cycles at most and reach the output ports 77
# cycles after they are taken, so a depth of 112 passes two records through
# both ports. Each step beyond it took minutes.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 112
cover: mode cover
cover: depth 85

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --top kg_loop_formal -G NUM_CHANNELS=2 -f loop_formal.f
prep -top kg_loop_formal
memory_map

[files]
formal/loop_formal.f
rtl/common/kg_pkg.sv
rtl/common/kg_if_dump.sv
rtl/common/kg_if_record.sv
rtl/common/kg_if_loop_stage.sv
rtl/common/kg_ram_1r1w.sv
rtl/common/kg_clear_tree.sv
rtl/common/kg_carry_save_sum.sv
rtl/loop/kg_loop_pkg.sv
rtl/loop/kg_loop_multiply.sv
rtl/loop/kg_loop_cordic.sv
rtl/loop/kg_loop_discriminator.sv
rtl/loop/kg_loop_filter.sv
rtl/loop/kg_loop_cn0.sv
rtl/loop/kg_loop_close.sv
rtl/loop/kg_loop_mode.sv
rtl/loop/kg_loop_writeback.sv
rtl/loop/kg_loop.sv
dv/checkers/kg_loop_order_checker.sv
formal/kg_loop_formal.sv
