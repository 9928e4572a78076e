-f rtl/common/common.f
-f rtl/common/ram.f
-f rtl/macros/macros.f
-f rtl/timing/timing.f
dv/timing/tb_timing.sv
