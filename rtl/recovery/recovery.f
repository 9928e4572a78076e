rtl/recovery/sdm_recovery_pkg.sv
rtl/recovery/sdm_recovery.sv
