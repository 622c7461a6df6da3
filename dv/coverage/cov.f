-f dv/tb/tb.f
dv/coverage/tq_cov.sv
