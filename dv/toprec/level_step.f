-f dv/top/harness.f
dv/toprec/tb_level_step.sv
