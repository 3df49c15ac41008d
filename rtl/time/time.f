rtl/time/kg_time_pkg.sv
rtl/time/kg_time_event.sv
rtl/time/kg_time_pps.sv
rtl/time/kg_time_pps_link.sv
rtl/time/kg_time_tic.sv
rtl/time/kg_time_pending.sv
rtl/time/kg_time_merge.sv
rtl/time/kg_time.sv
