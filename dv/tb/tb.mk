TB_DIR        := dv/tb
# TB_NUM_PE=2 builds and runs the top level at the layout build's array size, in its own
# folder and without fault injection
TB_NUM_PE     ?= 8
TB_BUILD      := $(BUILD)/tb$(if $(filter-out 8,$(TB_NUM_PE)),_pe$(TB_NUM_PE))
TB_OBJ        := $(TB_BUILD)/obj
TB_SIM        := $(TB_OBJ)/Vozp_pka
TB_SELFTEST   := $(TB_BUILD)/selftest
TB_CASES      := dv/tests/cases/ci.list dv/tests/cases/fault.list
ifeq ($(TOP_SET),full)
TB_CASES      += dv/tests/cases/full.list
endif
TB_CXX        ?= g++
TB_CXXFLAGS   := -O2 -std=c++17 -Wall -Wextra
# Model and testbench code at OPT_FAST, the model's run-once code at OPT_SLOW.
# The coverage model is built at -O1 because gcc -O2 takes over ten minutes on one
# of its files, against 13 s at -O1.
TB_OPT_FAST   ?= $(if $(filter 1,$(COVERAGE)),-O1,-O2)
TB_OPT_SLOW   ?= -O0
TB_GROUPS     ?= 0
TB_RUN_ARGS   ?=
TB_JOBS       ?= $(shell nproc)
TB_ONLY       ?=
TB_CASE_ARGS  ?=
TB_SRCS       := $(filter-out $(TB_DIR)/selftest_main.cpp,$(wildcard $(TB_DIR)/*.cpp))
TB_MODEL_SRCS := $(addprefix $(TB_DIR)/,selftest_main.cpp cases.cpp model_tests.cpp model.cpp bignum.cpp ref_openssl.cpp axi_mem.cpp keys.cpp)
TB_HDRS       := $(wildcard $(TB_DIR)/*.h)

# Bound checkers, in the order Verilator reads them
TB_SVA_NAMES  := ozp_axi_master_chk.sv ozp_axil_slave_chk.sv ozp_store_port_chk.sv ozp_array_chk.sv \
                 ozp_opstore_chk.sv ozp_opstore_bank_chk.sv ozp_aux_alu_sva.sv ozp_fault_mgr_sva.sv \
                 ozp_exp_seq_sva.sv ozp_exp_ctx_sva.sv ozp_dma_stage_chk.sv ozp_ram_2p_chk.sv \
                 ozp_mont_check_sva.sv ozp_ring_live_chk.sv ozp_dma_pause_chk.sv \
                 ozp_fault_inject.sv ozp_pka_binds.sv ozp_opstore_binds.sv
ifneq ($(TB_NUM_PE),8)
TB_SVA_NAMES  := $(filter-out ozp_fault_inject.sv,$(TB_SVA_NAMES))
endif
TB_SVA        := $(addprefix dv/sva/,$(TB_SVA_NAMES))

# RTL warnings are judged by make lint, so they do not stop the test build.
TB_VFLAGS      = --cc --exe --build --top-module ozp_pka -f $(RTL_F) --assert -O2 \
                 $(if $(filter-out 8,$(TB_NUM_PE)),-GNUM_PE=$(TB_NUM_PE) +define+OZP_TB_NO_FAULT_INJECT) \
                 --x-assign unique --x-initial unique --build-jobs 2 --output-groups $(TB_GROUPS) \
                 -Wno-fatal -Mdir $(TB_OBJ) -CFLAGS "-std=c++17 -Wall -Wextra -I$(CURDIR)/$(TB_DIR)" \
                 -MAKEFLAGS OPT_FAST=$(TB_OPT_FAST) -MAKEFLAGS OPT_SLOW=$(TB_OPT_SLOW) \
                 -MAKEFLAGS OPT_GLOBAL=-O2 -LDFLAGS -lcrypto

.PHONY: test-top test-top-model tb-build

TEST_TARGETS += test-top

$(TB_SELFTEST): $(TB_MODEL_SRCS) $(TB_HDRS)
	@mkdir -p $(TB_BUILD)
	$(TB_CXX) $(TB_CXXFLAGS) -o $@ $(TB_MODEL_SRCS) -lcrypto

$(TB_SIM): $(TB_SRCS) $(TB_HDRS) $(wildcard rtl/*.v rtl/*.vh rtl/*.f rtl/*/*.v) $(TB_SVA)
	@mkdir -p $(TB_OBJ)
	$(VERILATOR) $(TB_VFLAGS) $(TB_SVA) $(addprefix $(CURDIR)/,$(TB_SRCS))

tb-build: $(TB_SIM)

# Model and memory self-tests alone, without the design
test-top-model: $(TB_SELFTEST)
	$(TB_SELFTEST) $(TB_CASES)

# One simulator process per case, longest first. TB_ONLY takes a comma-separated
# list of case names, and TB_CASE_ARGS=--stop-on-failure starts no case after a failure.
test-top:
	@$(MAKE) --no-print-directory tb-build || { echo "top: 0 passed, 1 failed"; exit 1; }
	python3 scripts/case_run.py --jobs $(TB_JOBS) --known dv/tests/known_failures.list \
	  --times $(TB_BUILD)/case_times --order dv/tests/cases/case_times.list \
	  $(if $(TB_ONLY),--only $(TB_ONLY)) $(TB_CASE_ARGS) \
	  --sim "$(TB_SIM) +verilator+rand+reset+2 +num_pe=$(TB_NUM_PE) $(TB_RUN_ARGS)" $(TB_CASES)
