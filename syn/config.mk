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

# The slang frontend copies a module body per instance by default, which turns
# the 32 PEs into 32 separate modules that are each mapped on their own. With
# instance caching on, identical instances share one body and lkb_mmpe is
# synthesized once.
export SYNTH_SLANG_ARGS = --disable-instance-caching=false

# Duplicates and checkers must not be merged with the logic they check, so
# every module in the keep rows of syn/redundancy.txt stays a hierarchy of its
# own. syn/keep.tcl finds them under their slang names and also stops the FSM
# pass from re-encoding any register. The stock SYNTH_KEEP_MODULES needs the
# exact slang name, which differs between make synth and make synth-pe.
export SYN_KEEP_MODULES
export SYNTH_CANONICALIZE_TCL = $(SYN_KEEP_TCL)

# Two arrays are meant to be flops and logic, not macros: the sequencer's
# microcode table (128 x 52, a constant ROM) and the array's ring buffer
# (75 x 67), which is written and read in the same cycle. Both are above the
# default 4,096-bit guard.
export SYNTH_MEMORY_MAX_BITS = 8192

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
