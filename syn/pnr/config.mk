# DESIGN
export PLATFORM    = asap7
export DESIGN_NAME = $(UNIT)

PROJECT_DIR := $(abspath $(dir $(DESIGN_CONFIG))/../..)
PNR_DIR     := $(PROJECT_DIR)/syn/pnr

export VERILOG_FILES        = $(sort $(wildcard $(PROJECT_DIR)/rtl/*.v))
export VERILOG_INCLUDE_DIRS = $(PROJECT_DIR)/rtl
export SDC_FILE             = $(PNR_DIR)/constraint.sdc

# The array runs at two elements, with its multipliers hardened first.
ifeq ($(UNIT),ozp_mont_array)
export VERILOG_TOP_PARAMS = NUM_PE 2
export BLOCKS = ozp_mul64
endif

# The ring manager has about 3,900 ports, more than two tracks apart fit
# around its core, so its pins may sit on every track.
ifeq ($(UNIT),ozp_ring_mgr)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(PNR_DIR)/cts_repair.tcl
endif

# The DMA's read and write sides are hardened first, because the whole unit
# is over 50,000 cells. The unpacker stays at the top beside the beat queue.
ifeq ($(UNIT),ozp_dma)
export BLOCKS = ozp_dma_rd ozp_dma_wr
endif

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# CORNERS
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(RAM_LIBS) $(foreach block,$(BLOCKS),$(call block_lib,$(block),WC))
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(RAM_LIBS) $(foreach block,$(BLOCKS),$(call block_lib,$(block),BC))

block_lib = $(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(1)/base/$(1)_$(2).lib

# MACROS
RAM_MACROS = fakeram7_2048x39 fakeregfile_128x64
RAM_LIBS   = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export ADDITIONAL_LEFS += $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS += $(RAM_LIBS)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60

# REPORTS
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/final_checks.tcl
