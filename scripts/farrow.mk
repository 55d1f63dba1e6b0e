# =============================================================================
# farrow.mk : Farrow table generation and check
# =============================================================================

PYTHON ?= python3

.PHONY: farrow-gen farrow-check

# Rewrites rtl/itr/flw_farrow_pkg.sv, which is committed with its generator,
# and prints the passband error before and after rounding
farrow-gen:
	$(PYTHON) -P scripts/gen_farrow.py

farrow-check:
	$(PYTHON) -P scripts/gen_farrow.py --check
