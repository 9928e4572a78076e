rtl/recovery/sdm_recovery_pkg.sv
rtl/recovery/sdm_recovery_issue.sv
rtl/recovery/sdm_recovery_prepare.sv
rtl/recovery/sdm_recovery_command.sv
rtl/recovery/sdm_recovery_decision.sv
rtl/recovery/sdm_recovery.sv
