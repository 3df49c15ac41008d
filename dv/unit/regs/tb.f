-f rtl/common/common.f
-f rtl/common/checkers/checkers.f
-f rtl/regs/regs.f
-f rtl/regs/regs_checkers.f
dv/unit/regs/tb_regs.sv
dv/unit/regs/tb_regs_smallest.sv
dv/unit/regs/tb_regs_largest.sv
