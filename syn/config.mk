export PLATFORM = asap7
export DESIGN_NAME ?= tbr_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export TBR_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))..)
export TBR_BUILD ?= large

# SOURCES
TBR_FILE_LIST := $(shell cat $(TBR_ROOT)/rtl/tbr_$(TBR_BUILD).f)
export VERILOG_FILES = $(addprefix $(TBR_ROOT)/,$(filter-out +%,$(TBR_FILE_LIST)))
export VERILOG_DEFINES = -D TBR_ASAP7_MACROS $(patsubst +define+%,-D %,$(filter +define+%,$(TBR_FILE_LIST)))
export SDC_FILE = $(TBR_ROOT)/syn/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL ?= 1
export ADDER_MAP_FILE :=

# CORNERS
# Only whole-design timing sets the TBR_BLOCK views of separate blocks.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(TBR_BLOCK_LIBS_WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(TBR_BLOCK_LIBS_BC)

# RAM MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef $(TBR_BLOCK_LEFS)
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
export SKIP_LAST_GASP ?= 1

# Hold is repaired on estimated parasitics and signed off on extracted ones,
# so the repair keeps 30 ps in hand. On the extracted routes the smallest hold
# slack is 14.2 ps, 15.8 ps below the repair's target.
export HOLD_SLACK_MARGIN ?= 30
