-f rtl/common/common.f
-f rtl/common/ram.f
-f rtl/macros/macros.f
-f rtl/output/output.f
dv/output/tb_output.sv
