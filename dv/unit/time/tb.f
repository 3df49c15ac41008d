-f rtl/common/common.f
-f rtl/common/checkers/checkers.f
-f rtl/time/time.f
-f rtl/time/time_checkers.f
-f dv/checkers/time.f
dv/unit/time/tb_time.sv
