rtl/ingest/kg_ingest_checker.sv
rtl/ingest/kg_ingest_binds.sv
