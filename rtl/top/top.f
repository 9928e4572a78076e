rtl/top/sdm_symbol_record.sv
rtl/top/sdm_symbol_path.sv
rtl/top/sdm_top.sv
