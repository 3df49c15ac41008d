rtl/ingest/kg_ingest_adc.sv
rtl/ingest/kg_ingest_timebase.sv
rtl/ingest/kg_ingest_histogram.sv
rtl/ingest/kg_ingest_agc.sv
rtl/ingest/kg_ingest.sv
