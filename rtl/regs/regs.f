rtl/regs/sdm_regs_pkg.sv
rtl/regs/sdm_regs.sv
