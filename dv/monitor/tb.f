-f rtl/common/common.f
-f rtl/common/ram.f
-f rtl/macros/macros.f
-f rtl/monitor/monitor.f
dv/monitor/tb_monitor.sv
// The unit scenarios lock after DWELL alone, tb_floor.f keeps the qualification floor
-GQUALIFY_FLOOR=1
