-f rtl/common/common.f
-f rtl/common/ram.f
-f rtl/macros/macros.f
-f rtl/recovery/recovery.f
dv/recovery/tb_recovery.sv
