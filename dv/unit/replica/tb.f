-f dv/unit/corr/tb.f
dv/unit/replica/tb_replica_port.sv
