# COVERAGE
# With COVERAGE=1 the top-level, array and ALU test builds carry Verilator line and
# user coverage and the cover points, and every model writes a .dat file into
# COV_DAT when the testbench ends it. make coverage merges those files and reports.

COVERAGE      ?= 1
COV_DIR       := dv/cov
COV_BUILD     := $(BUILD)/cov
COV_DAT       := $(COV_BUILD)/dat
COV_STAMP     := $(COV_BUILD)/instrumented
COV_THRESHOLD ?= 90
COV_VFLAGS    := --coverage-line --coverage-user
COV_BENCHES   := top array alu
VERILATOR_COV ?= verilator_coverage

.PHONY: coverage coverage-run cov-clear-top cov-clear-array cov-clear-alu FORCE

ifeq ($(COVERAGE),1)
export OZP_COV_DIR := $(abspath $(COV_DAT))

TB_VFLAGS          += $(COV_VFLAGS)
TB_SVA             += dv/sva/ozp_cover.sv $(COV_DIR)/ozp_cov_dump.sv
TB_SRCS            += $(COV_DIR)/cov_dump.cpp
ARRAY_VFLAGS_EXTRA += $(COV_VFLAGS) +define+OZP_COV_ARRAY $(COV_DIR)/ozp_cov_dump.sv \
                      $(CURDIR)/$(COV_DIR)/cov_dump.cpp
ALU_VFLAGS_EXTRA   += $(COV_VFLAGS) +define+OZP_COV_ALU $(COV_DIR)/ozp_cov_dump.sv \
                      $(CURDIR)/$(COV_DIR)/cov_dump.cpp

# Each run starts from an empty set of its own files, so no result of older RTL is merged.
test-top: cov-clear-top
test-array: cov-clear-array
test-alu: cov-clear-alu
endif

cov-clear-top cov-clear-array cov-clear-alu:
	@mkdir -p $(COV_DAT)
	@rm -f $(COV_DAT)/$(subst cov-clear-,,$@)_*.dat

# The top-level model is rebuilt when the instrumentation is switched, because its
# rule does not see a change of flags.
$(COV_STAMP): FORCE
	@mkdir -p $(COV_BUILD)
	@echo "$(COVERAGE)" | cmp -s - $@ || echo "$(COVERAGE)" > $@

$(TB_SIM): $(COV_STAMP) $(COV_DIR)/cov_dump.cpp $(COV_DIR)/ozp_cov_dump.sv dv/sva/ozp_cover.sv

# Merge and report the files of the last make test. Every bench must have
# written a file after the last change to the RTL.
coverage:
	@status=0; \
	for bench in $(COV_BENCHES); do \
	  ls $(COV_DAT)/$${bench}_*.dat > /dev/null 2>&1 || \
	    { echo "FAIL no coverage file of the $$bench bench in $(COV_DAT) (make test with COVERAGE=1)"; status=1; }; \
	done; \
	if [ $$status -eq 0 ]; then \
	  newest=$$(ls -t rtl/*.v rtl/*.vh rtl/*.f | head -1); \
	  stale=$$(find $(COV_DAT) -name '*.dat' ! -newer $$newest | head -1); \
	  if [ -n "$$stale" ]; then echo "FAIL $$stale is older than $$newest"; status=1; fi; \
	fi; \
	if [ $$status -ne 0 ]; then echo "coverage: FAIL, no complete coverage data"; exit 1; fi
	@for bench in $(COV_BENCHES); do \
	  $(VERILATOR_COV) --write $(COV_BUILD)/$$bench.dat $(COV_DAT)/$${bench}_*.dat || exit 1; \
	  $(VERILATOR_COV) --write-info $(COV_BUILD)/$$bench.info $(COV_BUILD)/$$bench.dat || exit 1; \
	done
	@$(VERILATOR_COV) --write $(COV_BUILD)/merged.dat $(foreach b,$(COV_BENCHES),$(COV_BUILD)/$(b).dat)
	@$(VERILATOR_COV) --write-info $(COV_BUILD)/merged.info $(COV_BUILD)/merged.dat
	python3 $(COV_DIR)/report.py --info $(COV_BUILD)/merged.info --dat $(COV_BUILD)/merged.dat \
	  --exclusions $(COV_DIR)/exclusions.tsv --plan doc/test_plan.rst --threshold $(COV_THRESHOLD) \
	  $(foreach b,$(COV_BENCHES),--bench $(b)=$(COV_BUILD)/$(b))

# The instrumented tests and the report in one step
coverage-run:
	@status=0; \
	$(MAKE) --no-print-directory COVERAGE=1 test-top test-array test-alu || status=1; \
	$(MAKE) --no-print-directory COVERAGE=1 coverage || status=1; \
	exit $$status
