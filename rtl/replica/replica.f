rtl/replica/kg_replica_source.sv
rtl/replica/kg_replica_window.sv
rtl/replica/kg_replica.sv
