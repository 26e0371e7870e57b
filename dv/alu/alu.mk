# AUXILIARY ALU UNIT TEST
# The ALU against OpenSSL BN through a store model with the 3-cycle read latency and
# random grant delays. The log ends with "N passed, N failed", and a run that stops
# before that line counts as one failure.

ALU_DIR          := dv/alu
ALU_BUILD        := $(BUILD)/alu
ALU_SEED         ?= wagtail
ALU_RUN_ARGS     ?=
ALU_VFLAGS_EXTRA ?=
ALU_SVA          := dv/sva/ozp_aux_alu_sva.sv $(ALU_DIR)/ozp_alu_buf_chk.sv \
                    $(ALU_DIR)/ozp_alu_fault_inject.sv
ALU_VFLAGS       := --cc --exe --build -O2 --build-jobs 2 --assert \
                    --x-assign unique --x-initial unique +incdir+rtl
# The buffer check reads the macro models when the RAM wrapper maps to them.
ALU_RAM          := rtl/ozp_ram_2p.v
ifneq ($(shell grep -l fakeregfile_128x64 rtl/ozp_ram_2p.v 2>/dev/null),)
ALU_VFLAGS       += +define+OZP_RAM_2P_MACROS
ALU_RAM          += rtl/models/fakeregfile_128x64.v
endif

TEST_TARGETS += test-alu

.PHONY: test-alu alu-build

alu-build:
	@mkdir -p $(ALU_BUILD)
	@$(VERILATOR) $(ALU_VFLAGS) $(ALU_VFLAGS_EXTRA) --top-module ozp_aux_alu \
	  -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/array" -LDFLAGS -lcrypto \
	  --Mdir $(ALU_BUILD)/obj -o Vtb_alu \
	  -f rtl/common.f rtl/ozp_mul16.v $(ALU_RAM) -f rtl/alu.f $(ALU_SVA) $(ALU_DIR)/tb_alu.cpp \
	  > $(ALU_BUILD)/build.log 2>&1 \
	  || { tail -40 $(ALU_BUILD)/build.log; exit 1; }

test-alu:
	@mkdir -p $(ALU_BUILD)
	@rm -f $(ALU_BUILD)/alu.log; status=0; \
	$(MAKE) --no-print-directory alu-build || status=1; \
	if [ $$status -eq 0 ]; then \
	  $(ALU_BUILD)/obj/Vtb_alu +verilator+rand+reset+2 +verilator+seed+3 \
	    --seed $(ALU_SEED) $(ALU_RUN_ARGS) > $(ALU_BUILD)/alu.log 2>&1; \
	  grep -v -E '^-Info' $(ALU_BUILD)/alu.log; \
	fi; \
	python3 scripts/test_summary.py --suite alu alu=$(ALU_BUILD)/alu.log || status=1; \
	exit $$status
