rtl/common/sdm_pkg.sv
rtl/output/sdm_output.sv
