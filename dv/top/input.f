-f dv/top/harness.f
dv/top/tb_top_input.sv
