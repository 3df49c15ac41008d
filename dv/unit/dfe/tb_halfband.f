-f rtl/common/common.f
-f rtl/dfe/dfe.f
dv/unit/dfe/tb_dfe_halfband.sv
