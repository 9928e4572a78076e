-f rtl/common/ram.f
-f rtl/macros/macros.f
dv/ram/tb_ram_check_1r1w.sv
dv/ram/tb_ram_check_1p.sv
dv/ram/tb_ram.sv
