export PLATFORM = asap7
export DESIGN_NAME ?= sdm_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

export VERILOG_FILES = $(SDM_VERILOG_FILES)
export SDC_FILE = $(SDM_SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# RAM MACROS
SDM_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
             fakeram_32x46 fakeram7_128x64 fakeram7_256x32 fakeram7_256x256 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach macro,$(SDM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SDM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export ADDER_MAP_FILE =

# The flow's memory check also counts ROM tables and register arrays that stay in
# flops on purpose. The largest is the carrier's 1024 x 29 sin/cos table.
export SYNTH_MEMORY_MAX_BITS = 32768
