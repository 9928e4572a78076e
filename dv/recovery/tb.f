-f rtl/common/common.f
-f rtl/common/ram.f
-f rtl/macros/macros.f
-f rtl/recovery/recovery.f
dv/recovery/tb_recovery.sv
// The unit scenarios lock after DWELL alone, tb_floor.f keeps the qualification floor
-GQUALIFY_FLOOR=1
