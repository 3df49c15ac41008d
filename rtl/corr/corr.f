rtl/corr/kg_corr_pkg.sv
rtl/corr/kg_corr_trig.sv
rtl/corr/kg_corr_prep.sv
rtl/corr/kg_corr_read.sv
rtl/corr/kg_corr_nco.sv
rtl/corr/kg_corr_mac.sv
rtl/corr/kg_corr_seq.sv
rtl/corr/kg_corr_jobs.sv
rtl/corr/kg_corr_output.sv
rtl/corr/kg_corr.sv
