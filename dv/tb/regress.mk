REGRESS_CASES ?= dv/tests/cases/regress.list
REGRESS_ARGS  ?=
REGRESS_JOBS  ?= $(TB_JOBS)

.PHONY: regress

# Acceptance regression, outside make test, one simulator process per band
regress:
	@$(MAKE) --no-print-directory tb-build || { echo "top: 0 passed, 1 failed"; exit 1; }
	python3 scripts/case_run.py --jobs $(REGRESS_JOBS) --known dv/tests/known_failures.list \
	  --order dv/tests/cases/case_times.list \
	  --sim "$(TB_SIM) +verilator+rand+reset+2 $(REGRESS_ARGS)" $(REGRESS_CASES)
