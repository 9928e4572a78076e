-f dv/top/harness.f
dv/topmodel/tb_topmodel.sv
