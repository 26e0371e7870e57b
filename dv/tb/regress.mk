REGRESS_CASES ?= dv/tests/cases/regress.list
REGRESS_ARGS  ?=

.PHONY: regress

# Acceptance regression, outside make test
regress:
	@$(MAKE) --no-print-directory tb-build || { echo "top: 0 passed, 1 failed"; exit 1; }
	$(TB_SIM) +verilator+rand+reset+2 $(REGRESS_ARGS) --known dv/tests/known_failures.list $(REGRESS_CASES)
