-f rtl/common/common.f
-f rtl/common/ram.f
-f rtl/macros/macros.f
-f rtl/monitor/monitor.f
dv/monitor/tb_monitor.sv
