-f dv/top/harness.f
dv/toprec/tb_toprec_events.sv
