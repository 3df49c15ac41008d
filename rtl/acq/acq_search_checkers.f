rtl/acq/kg_acq_accum_checker.sv
rtl/acq/kg_acq_peak_checker.sv
rtl/acq/kg_acq_cache_checker.sv
rtl/acq/kg_acq_spectrum_checker.sv
rtl/acq/kg_acq_replica_checker.sv
rtl/acq/kg_acq_doppler_checker.sv
rtl/acq/kg_acq_power_checker.sv
rtl/acq/kg_acq_search_binds.sv
