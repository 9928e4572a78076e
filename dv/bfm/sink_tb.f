rtl/common/sdm_pkg.sv
dv/common/sdm_tb_pkg.sv
dv/common/axis_sink.sv
dv/bfm/tb_axis_sink.sv
