# OpenROAD flow configuration for Lakebed-PKA on ASAP7
# SYN_DESIGN, SYN_FILES and SYN_DEFINES come from syn/syn.mk

export PLATFORM = asap7
export DESIGN_NAME = $(SYN_DESIGN)
export DESIGN_NICKNAME = $(SYN_DESIGN)

export VERILOG_FILES = $(SYN_FILES)
export VERILOG_INCLUDE_DIRS = $(SYN_RTL)
export VERILOG_DEFINES = $(SYN_DEFINES)
export SDC_FILE = $(SYN_SDC)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE =

# Slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
