-f rtl/common/common.f
-f rtl/common/ram.f
-f rtl/macros/macros.f
-f rtl/ingest/ingest.f
-f rtl/sched/sched.f
dv/sched/tb_sched.sv
