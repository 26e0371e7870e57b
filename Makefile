# Ouzel-PKA build and test entry points.

SHELL      := /bin/bash
BUILD      ?= build
RTL_F      := rtl/ozp_pka.f
TOP        := ozp_pka
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
JOBS       ?= $(shell nproc)

# Verilator builds share compiled objects through ccache when it is installed.
# Paths are hashed relative to the tree, so that the mutant copies hit too.
ifneq ($(shell command -v ccache),)
export OBJCACHE          ?= ccache
export CCACHE_BASEDIR    ?= $(CURDIR)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

.PHONY: all lint elab test help synth synth-unit mutants mutant-runs equiv formal
.PHONY: pnr

all: lint elab test

help:
	@echo "make lint    Verilator -Wall and slang on both builds (NUM_PE 8 and 2)"
	@echo "make elab    Yosys reads the design, no latch, loop, undriven or multiply driven net"
	@echo "make test    unit and top-level tests"
	@echo "make synth   Yosys to ASAP7 cells, OpenSTA at the slow corner (NUM_PE 8)"
	@echo "make synth SYNTH_PARAMS=\"NUM_PE=2\"   the same with a top parameter overridden"
	@echo "make synth-unit UNIT=ozp_mont_pe   the same for one unit top"
	@echo "make mutants run the killed mutants against their cases, after make equiv"
	@echo "make mutant-runs   the same without make equiv"
	@echo "make equiv   prove the mutants marked equivalent"
	@echo "make formal  SymbiYosys proofs in dv/formal"
	@echo "make pnr UNIT=ozp_fault_mgr   OpenROAD flow on ASAP7 for one unit, then the report check"
	@echo "make pnr     the same for every unit in turn, the array at NUM_PE 2"
	@echo "make gate    the NUM_PE 2 netlist in Icarus, reset from X and one MODEXP and CRT job"

# LINT
lint:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) syn/lint_waivers.vlt -f $(RTL_F)
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -GNUM_PE=2 syn/lint_waivers.vlt -f $(RTL_F)
	$(SLANG) --top $(TOP) -f $(RTL_F) --error-limit=50
	$(SLANG) --top $(TOP) -f $(RTL_F) -G NUM_PE=2 --error-limit=50

# ELABORATION
elab:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# SYNTHESIS
# SYNTH_PARAMS overrides top parameters and names the output folder after them,
# for example SYNTH_PARAMS="NUM_PE=2" writes to ozp_pka_NUM_PE2. We time the
# paths between units at NUM_PE 2. Every unit and every bus between units is
# kept, and only the copies of the processing element go, which take most of
# the two hours of the NUM_PE 8 run. A net that reaches every element drives a
# quarter of its load there, so the array's broadcast paths read optimistic.
SYNTH_PARAMS ?=
synth:
	SYNTH_DIR=$(BUILD)/synth SYNTH_PARAMS="$(SYNTH_PARAMS)" syn/synth.sh $(TOP)

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: give the unit top as UNIT=<module>"; exit 1; }
	SYNTH_DIR=$(BUILD)/synth syn/synth.sh $(UNIT)

# LAYOUT
# Every unit is a design of its own, from one config.mk and SDC. Units run one
# after another, because a layout of 60,000 cells takes about 18 GB.
FLOW_HOME   ?= /opt/orfs/flow
PNR_UNITS   := ozp_fault_mgr ozp_regs ozp_opstore ozp_ring_mgr ozp_dma ozp_aux_alu ozp_exp_seq ozp_mont_array
PNR_THREADS ?= $(JOBS)
PNR_WORK    := $(abspath $(BUILD))/pnr
UNIT        ?= $(PNR_UNITS)
pnr:
	@for unit in $(UNIT); do \
	  FLOW_HOME=$(FLOW_HOME) syn/pnr/run.sh $$unit $(PNR_WORK) $(PNR_THREADS) || exit 1; \
	done

# FORMAL
formal:
	BUILD=$(BUILD) dv/formal/run.sh

# MUTANTS
MUTANT_JOBS ?= 2
# A run past its row's time-out, or past this many seconds for a row without
# one, is a time-out and never a kill
MUTANT_TIMEOUT ?= 2400
mutants: equiv
	$(MAKE) --no-print-directory mutant-runs

mutant-runs:
	python3 scripts/mutant_run.py --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)

equiv:
	BUILD=$(BUILD) dv/mutants/equiv/run.sh

# TESTS
-include dv/array/array.mk
-include dv/alu/alu.mk
-include dv/tb/tb.mk
-include dv/faults/faults.mk
-include dv/tb/regress.mk
-include dv/cov/cov.mk
-include dv/gate/gate.mk

test: $(TEST_TARGETS)
	@echo "all test targets ran: $(TEST_TARGETS)"
