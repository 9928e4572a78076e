-f rtl/common/common.f
-f rtl/common/ram.f
-f rtl/macros/macros.f
-f rtl/agc/agc.f
dv/agc/tb_agc.sv
