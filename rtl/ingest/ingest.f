rtl/ingest/sdm_ingest_pkg.sv
rtl/ingest/sdm_ingest.sv
