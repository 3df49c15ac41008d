rtl/regs/kg_regs_pkg.sv
rtl/regs/kg_regs_axil.sv
rtl/regs/kg_regs_decode.sv
rtl/regs/kg_regs_indirect.sv
rtl/regs/kg_regs_irq.sv
rtl/regs/kg_regs_tables.sv
rtl/regs/kg_regs_config.sv
rtl/regs/kg_regs.sv
