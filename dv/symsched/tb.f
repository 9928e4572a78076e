-f rtl/common/common.f
-f rtl/common/ram.f
-f rtl/macros/macros.f
-f rtl/sched/sched.f
-f rtl/sched/symsched.f
dv/symsched/tb_symsched.sv
