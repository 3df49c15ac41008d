-f rtl/common/common.f
-f rtl/mitig/mitig.f
-f rtl/mitig/mitig_checkers.f
dv/unit/mitig/tb_mitig_notch.sv
