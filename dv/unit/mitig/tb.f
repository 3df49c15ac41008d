-f rtl/common/common.f
-f rtl/mitig/mitig.f
-f rtl/mitig/mitig_checkers.f
+incdir+dv/unit/mitig
dv/model/kg_model_dpi.sv
dv/unit/mitig/tb_mitig.sv
