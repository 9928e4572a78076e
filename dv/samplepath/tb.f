-f rtl/common/common.f
-f rtl/common/ram.f
-f rtl/macros/macros.f
-f rtl/sched/sample_path.f
dv/samplepath/tb_sample_path.sv
