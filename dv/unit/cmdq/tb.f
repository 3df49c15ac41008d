-f rtl/common/common.f
-f rtl/common/macros/macros.f
-f rtl/common/checkers/checkers.f
-f rtl/cmdq/cmdq.f
-f rtl/cmdq/cmdq_checkers.f
dv/unit/cmdq/tb_cmdq.sv
