-f rtl/common/common.f
-f rtl/dfe/dfe.f
-f rtl/dfe/dfe_checkers.f
dv/model/kg_model_dpi.sv
dv/unit/dfe/tb_dfe.sv
