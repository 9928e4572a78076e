# Output FIFO and skid stage, 2 channels, FIFO of 4 words, no channel removal
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -D FIFO_ONLY sdm_pkg_out_fifo.sv sdm_ram_pkg.sv sdm_ram_flop_1r1w.sv sdm_ram_flop_1p.sv sdm_ram_1r1w.sv sdm_ram_1p.sv sdm_output.sv sdm_output_formal.sv --top sdm_output_formal
setundef -undriven -anyseq
prep -top sdm_output_formal

[files]
build/formal/pkg/sdm_pkg_out_fifo.sv
rtl/common/sdm_ram_pkg.sv
rtl/common/sdm_ram_flop_1r1w.sv
rtl/common/sdm_ram_flop_1p.sv
rtl/common/sdm_ram_1r1w.sv
rtl/common/sdm_ram_1p.sv
rtl/output/sdm_output.sv
formal/output/sdm_output_formal.sv
