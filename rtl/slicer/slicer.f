rtl/slicer/sdm_slicer.sv
