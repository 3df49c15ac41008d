rtl/replica/kg_replica_checker.sv
rtl/replica/kg_replica_window_checker.sv
rtl/replica/kg_replica_binds.sv
