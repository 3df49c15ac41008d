-f rtl/common/macros/macros.f
rtl/common/kg_ram_sp.sv
rtl/common/kg_ram_1r1w.sv
dv/unit/common/tb_ram.sv
