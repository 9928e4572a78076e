rtl/output/sdm_output.sv
