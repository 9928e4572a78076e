rtl/sched/sdm_symbol_sched_pkg.sv
rtl/sched/sdm_symbol_sched.sv
