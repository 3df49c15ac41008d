-f rtl/common/common.f
-f rtl/common/checkers/checkers.f
-f rtl/ingest/ingest.f
-f rtl/ingest/ingest_checkers.f
dv/unit/ingest/tb_ingest.sv
