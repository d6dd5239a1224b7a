# OpenROAD flow settings for Bluefish-MCD units on ASAP7
#
# Set DESIGN_NAME to the unit's top and VERILOG_FILES to its sources,
# without the macro simulation models.

export PLATFORM = asap7
export DESIGN_NICKNAME ?= bmcd
export SDC_FILE = $(BMCD_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_INCLUDE_DIRS = $(BMCD_ROOT)/rtl/common
export VERILOG_DEFINES = -D BMCD_ASAP7_CELLS

export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LEFS = $(sort $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef $(PLATFORM_DIR)/lef/fakeregfile*.lef))
export ADDITIONAL_LIBS = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram*.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile*.lib))
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE =

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# The report drain's reciprocal table (256 constants of 17 bits) reaches the
# flow's memory check as a 4,352-bit ROM. It holds no state, so the limit is
# raised to its size for this unit alone.
ifeq ($(DESIGN_NAME),bmcd_rpt)
export SYNTH_MEMORY_MAX_BITS = 4352
endif
