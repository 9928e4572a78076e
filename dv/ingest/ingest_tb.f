-f rtl/common/common.f
-f rtl/common/ram.f
-f rtl/macros/macros.f
-f rtl/ingest/ingest.f
dv/ingest/tb_ingest.sv
