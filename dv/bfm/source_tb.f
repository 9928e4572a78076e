rtl/common/sdm_pkg.sv
dv/common/sdm_tb_pkg.sv
dv/common/channel_gen.sv
dv/common/axis_source.sv
dv/bfm/tb_axis_source.sv
