# DESIGN
export PLATFORM    = asap7
export DESIGN_NAME = $(UNIT)

PROJECT_DIR := $(abspath $(dir $(DESIGN_CONFIG))/../..)
PNR_DIR     := $(PROJECT_DIR)/syn/pnr

export VERILOG_INCLUDE_DIRS = $(PROJECT_DIR)/rtl
export SDC_FILE             = $(PNR_DIR)/constraint.sdc

# HARDENED BLOCKS
# A block is laid out as a design of its own under its parent's nickname
# (DESIGN_NICKNAME), and its parent reads it as a macro through the flow's
# BLOCKS. The parent's synthesis leaves out the block's source, so that its
# instances bind to the block's Liberty cell, and drops their parameter
# overrides, which Yosys refuses on a Liberty cell. Each block is therefore
# given exactly the parameters of its instances here.
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# The array runs at two elements. Its multipliers (five per element) and its
# two chain slots are hardened first, which leaves the elements' own logic,
# the wrap FIFO and the array glue to the array's run.
ARRAY_PE = 2
ifeq ($(UNIT),ozp_mont_array)
export VERILOG_TOP_PARAMS = NUM_PE $(ARRAY_PE)
export BLOCKS             = ozp_mul64 ozp_mul64_low ozp_mont_slot
export CORE_UTILIZATION   = 50
endif

# The DMA's read and write sides are hardened first, because the whole unit
# is over 50,000 cells. The unpacker stays at the top beside the beat queue.
ifeq ($(UNIT),ozp_dma)
export BLOCKS = ozp_dma_rd ozp_dma_wr
endif

# The sequencer's four job contexts are one block, laid out once and placed
# four times, with the context number on a port.
ifeq ($(UNIT),ozp_exp_seq)
export BLOCKS = ozp_exp_ctx
endif

export VERILOG_FILES = $(filter-out $(foreach block,$(BLOCKS),$(PROJECT_DIR)/rtl/$(block).v), \
                         $(sort $(wildcard $(PROJECT_DIR)/rtl/*.v)))

# A parent's ring on M6 and M7 needs 2 um between core and die. Its macros
# keep 4 um apart, because the grid cannot repair the M2 rails in a narrower
# channel between two of them.
ifneq ($(BLOCKS),)
export SYNTH_SLANG_ARGS = -Wno-undefined-param-override
export PDN_TCL          = $(PNR_DIR)/pdn_top.tcl
export CORE_MARGIN      = 2
export MACRO_PLACE_HALO = 4 4
endif

# A block's grid and routing stop at M5, so that its parent's M6 straps can
# cross it and reach its M5 power pins.
ifneq ($(DESIGN_NICKNAME),$(DESIGN_NAME))
export PDN_TCL           = $(PNR_DIR)/pdn_block.tcl
export MAX_ROUTING_LAYER = M5
endif

# The slot's RAMs cover M1 to M4, so its signals need M6 to cross them. It
# takes the platform's grid, whose power pins are on M6, and its parent
# reaches them from M7.
ifeq ($(DESIGN_NICKNAME),ozp_mont_array_ozp_mont_slot)
export VERILOG_TOP_PARAMS = NUM_PE $(ARRAY_PE) PE_W 1 PRM_W 75
export PDN_TCL            = $(PLATFORM_DIR)/openRoad/pdn/grid_strategy-M1-M2-M5-M6.tcl
export MAX_ROUTING_LAYER  = M6
endif

# The wide halo leaves channels for the wires between the four contexts
ifeq ($(UNIT),ozp_exp_seq)
export MACRO_PLACE_HALO = 10 10
endif

ifeq ($(DESIGN_NICKNAME),ozp_exp_seq_ozp_exp_ctx)
export PDN_TCL          = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export CORE_UTILIZATION = 35
endif

# An input that loads a register directly needs about 130 ps of hold padding
# at the fast corner, because the SDC times the ports from the ideal clock and
# the clock tree adds that much inside. The context block has about 1,100 of
# them, and its parent carries the descriptor to all four blocks. One repair
# call inserts at most a fifth of the design's cell count in buffers, so the
# clock tree step repairs hold to -90 ps and the global route repair, at zero
# margin, does the rest.
ifneq ($(filter ozp_exp_seq ozp_exp_ctx,$(UNIT)),)
ifneq ($(filter do-4_1_cts,$(MAKECMDGOALS)),)
export HOLD_SLACK_MARGIN = -90
endif
endif

# The ring manager has about 3,900 ports, more than fit two tracks apart
# around its core, so its pins may sit on every track. Its hold repair after
# the clock tree runs from cts_repair.tcl with a higher buffer cap.
ifeq ($(UNIT),ozp_ring_mgr)
export PLACE_PINS_ARGS        = -min_distance 1 -min_distance_in_tracks
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(PNR_DIR)/cts_repair.tcl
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
export MACRO_PLACE_HALO ?= 2 2

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60

# REPORTS
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/final_checks.tcl
