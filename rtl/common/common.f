rtl/common/sdm_pkg.sv
rtl/common/sdm_rr_arbiter.sv
rtl/common/sdm_delay.sv
rtl/common/sdm_spacing_check.sv
rtl/common/sdm_job_pipe.sv
