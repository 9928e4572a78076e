# Output hold-back, 2 channels of 4 records, output FIFO of 64 words in flops
# Bounded check of 28 cycles from reset, enough to fill a ring, overflow it, remove
# the channel and push its flush.
[options]
mode bmc
depth 40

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
