-f rtl/common/common.f
-f rtl/slicer/slicer.f
dv/slicer/tb_slicer.sv
