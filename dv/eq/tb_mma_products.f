-f rtl/common/common.f
-f rtl/common/ram.f
-f rtl/macros/macros.f
-f rtl/eq/eq.f
dv/eq/tb_eq_mma_products.sv
