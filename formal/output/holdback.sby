# Output hold-back, 2 channels in rings of 2 records, output FIFO of 8 words, 2-bit fields
# Bounded check of 24 cycles from reset, which reaches a full ring, an event, a removal
# and its flush. abc pdr did not close in 10 minutes.
[options]
mode bmc
depth 24

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL sdm_pkg_output.sv sdm_ram_pkg.sv sdm_ram_flop_1r1w.sv sdm_ram_flop_1p.sv sdm_ram_1r1w.sv sdm_ram_1p.sv sdm_output.sv sdm_output_formal.sv --top sdm_output_formal
setundef -undriven -anyseq
prep -top sdm_output_formal

[files]
build/formal/pkg/sdm_pkg_output.sv
rtl/common/sdm_ram_pkg.sv
rtl/common/sdm_ram_flop_1r1w.sv
rtl/common/sdm_ram_flop_1p.sv
rtl/common/sdm_ram_1r1w.sv
rtl/common/sdm_ram_1p.sv
rtl/output/sdm_output.sv
formal/output/sdm_output_formal.sv
