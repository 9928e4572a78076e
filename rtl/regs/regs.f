rtl/regs/sdm_regs_pkg.sv
rtl/regs/sdm_regs_limit.sv
rtl/regs/sdm_regs.sv
