# Sample scheduler command landings, 2 channels and a 4-bit interpolant count.
# The timing NCO is replaced by one with free results and the shipped latency.
# Bounded check of 16 cycles from reset, because abc pdr did not close in 15 minutes.
[options]
mode bmc
depth 16

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL sdm_pkg_two.sv sdm_rr_arbiter.sv sdm_sched_pkg.sv sdm_timing_nco_free.sv sdm_sample_sched.sv sdm_sample_sched_formal.sv --top sdm_sample_sched_formal -G CHECKS=2
setundef -undriven -anyseq
prep -top sdm_sample_sched_formal

[files]
build/formal/pkg/sdm_pkg_two.sv
rtl/common/sdm_rr_arbiter.sv
rtl/sched/sdm_sched_pkg.sv
formal/sched/sdm_timing_nco_free.sv
rtl/sched/sdm_sample_sched.sv
formal/sched/sdm_sample_sched_formal.sv
