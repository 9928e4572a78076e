rtl/common/sdm_pkg.sv
