-f rtl/common/common.f
-f rtl/common/ram.f
-f rtl/macros/macros.f
-f rtl/regs/regs.f
-f rtl/sched/sample_path.f
-f rtl/eq/eq.f
-f rtl/carrier/carrier.f
-f rtl/slicer/slicer.f
-f rtl/monitor/monitor.f
-f rtl/recovery/recovery.f
-f rtl/output/output.f
-f rtl/sched/symsched.f
-f rtl/top/top.f
dv/common/sdm_tb_pkg.sv
dv/common/channel_gen.sv
dv/common/apb_bfm.sv
dv/common/axis_source.sv
dv/common/axis_sink.sv
dv/top/top_harness_pkg.sv
dv/top/top_harness.sv
