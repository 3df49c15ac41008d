-f rtl/common/common.f
-f rtl/mitig/mitig.f
-f rtl/mitig/mitig_checkers.f
+incdir+dv/unit/mitig
dv/unit/mitig/tb_mitig_notch.sv
