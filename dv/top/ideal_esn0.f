rtl/common/sdm_pkg.sv
rtl/regs/sdm_regs_pkg.sv
dv/common/sdm_tb_pkg.sv
dv/top/top_harness_pkg.sv
dv/top/tb_ideal_esn0.sv
