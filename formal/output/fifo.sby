# Output FIFO and skid stage, 2 channels in rings of 2 records, FIFO of 2 words, 2-bit fields
# Bounded check of 28 cycles from reset, which fills the FIFO and the skid stage under
# backpressure. abc pdr did not close in 10 minutes.
[options]
mode bmc
depth 28

[engines]
abc bmc3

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
