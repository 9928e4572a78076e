-f dv/top/harness.f
dv/top/tb_bringup.sv
