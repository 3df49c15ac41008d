rtl/acq/kg_acq_accum_pkg.sv
rtl/acq/kg_acq_doppler.sv
rtl/acq/kg_acq_power.sv
rtl/acq/kg_acq_accum.sv
rtl/acq/kg_acq_peak.sv
rtl/acq/kg_acq_cache.sv
rtl/acq/kg_acq_spectrum.sv
rtl/acq/kg_acq_spectrum_build.sv
rtl/acq/kg_acq_replica.sv
