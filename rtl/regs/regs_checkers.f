rtl/regs/kg_regs_checker.sv
rtl/regs/kg_regs_bind.sv
