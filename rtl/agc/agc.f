rtl/agc/sdm_agc_pkg.sv
rtl/agc/sdm_agc.sv
