-f dv/top/harness.f
dv/gates/tb_gates.sv
