# MONTGOMERY ARRAY UNIT TEST
# Two array models (NUM_PE 8 and 2) and the AXI checker self-test run side by side. Each prints
# "N passed, N failed" last, and a model that stops before that line counts as one failure.

ARRAY_DIR          := dv/array
ARRAY_BUILD        := $(BUILD)/array
ARRAY_RTL_F        ?= rtl/array.f
ARRAY_SEED         ?= heron
ARRAY_RUN_ARGS     ?=
ARRAY_VFLAGS_EXTRA ?=
ARRAY_PES          := 8 2
ARRAY_SVA          := dv/sva/ozp_array_chk.sv dv/sva/ozp_store_port_chk.sv dv/sva/ozp_ram_2p_chk.sv \
                      dv/sva/ozp_mont_check_sva.sv $(ARRAY_DIR)/ozp_array_ring_chk.sv \
                      $(ARRAY_DIR)/ozp_array_binds.sv $(ARRAY_DIR)/check_cases.sv
ARRAY_SVA          += $(ARRAY_DIR)/ozp_array_prm_drop.sv $(ARRAY_DIR)/ozp_array_idle_probe.sv \
                      $(ARRAY_DIR)/ozp_array_written_probe.sv
ARRAY_VFLAGS       := --cc --exe --build -O2 --build-jobs 2 --assert \
                      --x-assign unique --x-initial unique +incdir+rtl
SVA_SELFTEST       := dv/sva/selftest/ozp_chk_harness.sv dv/sva/ozp_axi_master_chk.sv \
                      dv/sva/ozp_axil_slave_chk.sv dv/sva/selftest/tb_sva.cpp
ARRAY_LOGS         := $(foreach pe,$(ARRAY_PES),$(ARRAY_BUILD)/pe$(pe).log) $(ARRAY_BUILD)/sva.log

TEST_TARGETS += test-array

.PHONY: test-array array-build

array-build:
	@mkdir -p $(ARRAY_BUILD)
	@for pe in $(ARRAY_PES); do \
	  $(VERILATOR) $(ARRAY_VFLAGS) $(ARRAY_VFLAGS_EXTRA) --top-module ozp_mont_array -GNUM_PE=$$pe \
	    -CFLAGS "-O2 -std=c++17 -DTB_NUM_PE=$$pe -I$(CURDIR)/$(ARRAY_DIR)" -LDFLAGS -lcrypto \
	    --Mdir $(ARRAY_BUILD)/pe$$pe -o Vtb_array \
	    -f $(ARRAY_RTL_F) $(ARRAY_SVA) $(ARRAY_DIR)/tb_array.cpp \
	    > $(ARRAY_BUILD)/pe$$pe.build.log 2>&1 \
	    || { tail -40 $(ARRAY_BUILD)/pe$$pe.build.log; exit 1; }; \
	done
	@$(VERILATOR) $(ARRAY_VFLAGS) --top-module ozp_chk_harness -CFLAGS "-O2 -std=c++17" \
	  --Mdir $(ARRAY_BUILD)/sva -o Vtb_sva $(SVA_SELFTEST) \
	  > $(ARRAY_BUILD)/sva.build.log 2>&1 \
	  || { tail -40 $(ARRAY_BUILD)/sva.build.log; exit 1; }

# Assertion messages stay in the logs, where the checker self-test provokes many on purpose.
test-array:
	@mkdir -p $(ARRAY_BUILD)
	@rm -f $(ARRAY_LOGS); status=0; \
	$(MAKE) --no-print-directory array-build || status=1; \
	if [ $$status -eq 0 ]; then \
	  for pe in $(ARRAY_PES); do \
	    ( $(ARRAY_BUILD)/pe$$pe/Vtb_array +verilator+rand+reset+2 +verilator+seed+$$pe \
	        --seed $(ARRAY_SEED) $(ARRAY_RUN_ARGS) > $(ARRAY_BUILD)/pe$$pe.log 2>&1 ) & \
	  done; \
	  ( $(ARRAY_BUILD)/sva/Vtb_sva > $(ARRAY_BUILD)/sva.log 2>&1 ) & \
	  for job in $$(jobs -p); do wait $$job; done; \
	  for log in $(ARRAY_LOGS); do \
	    echo "== $$log"; grep -v -E '^\[[0-9]+\] %Error|^-Info|^%Error: .*\$$stop' $$log; \
	  done; \
	fi; \
	python3 scripts/test_summary.py --suite array \
	  $(foreach pe,$(ARRAY_PES),pe$(pe)=$(ARRAY_BUILD)/pe$(pe).log) sva=$(ARRAY_BUILD)/sva.log \
	  || status=1; \
	exit $$status
