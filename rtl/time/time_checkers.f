rtl/time/kg_time_checker.sv
rtl/time/kg_time_slots_checker.sv
rtl/time/kg_time_request_checker.sv
rtl/time/kg_time_binds.sv
