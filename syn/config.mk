# Layout configuration for the ASAP7 flow
#
# The full design is too large to lay out whole, so a block is chosen by
# DESIGN_NAME and, for the top, its size by CORES and LANES. Every block
# shares this file and apy.sdc.

PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM          = asap7
export DESIGN_NAME      ?= apy_top
export DESIGN_NICKNAME  ?= $(DESIGN_NAME)

CORES ?= 8
LANES ?= 4

# Sources and build options
export VERILOG_FILES     = $(addprefix $(PROJECT_DIR)/,$(shell grep -v '^\s*\(#\|$$\)' $(PROJECT_DIR)/rtl/apy.f))
export VERILOG_DEFINES   = -D APY_ASAP7_MACROS
ifeq ($(DESIGN_NAME),apy_top)
export VERILOG_TOP_PARAMS = CORES $(CORES) LANES $(LANES)
endif
export SDC_FILE          = $(PROJECT_DIR)/syn/apy.sdc

# The mover's landing FIFO holds 32 flits of 303 bits in flops, over the
# default limit of 4,096 bits. Every larger array sits in a macro.
export SYNTH_MEMORY_MAX_BITS = 16384

# Memory macros
export ADDITIONAL_LEFS   = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                           $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS   = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                           $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

# The macros have no GDS of their own, only abstracts
export GDS_ALLOW_EMPTY   = fake.*

# Corners
export CORNER            = WC
export CORNERS           = WC BC
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN      ?= 2
export PLACE_DENSITY    ?= 0.55
export MACRO_PLACE_HALO  = 2 2
