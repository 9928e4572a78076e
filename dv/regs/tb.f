-f rtl/common/common.f
-f rtl/common/ram.f
-f rtl/macros/macros.f
-f rtl/regs/regs.f
dv/common/apb_bfm.sv
dv/regs/tb_regs.sv
