rtl/common/sdm_ram_pkg.sv
rtl/common/sdm_ram_flop_1r1w.sv
rtl/common/sdm_ram_flop_1p.sv
rtl/common/sdm_ram_regfile.sv
rtl/common/sdm_ram_sram.sv
rtl/common/sdm_ram_tile_1r1w.sv
rtl/common/sdm_ram_tile_1p.sv
rtl/common/sdm_ram_1r1w.sv
rtl/common/sdm_ram_1p.sv
