-f rtl/acq/acq_fft.f
-f rtl/acq/acq_search.f
-f rtl/acq/acq_control.f
rtl/acq/kg_acq_glue.sv
rtl/acq/kg_acq.sv
