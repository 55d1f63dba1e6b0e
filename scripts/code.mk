# =============================================================================
# code.mk : QC-LDPC code package generation and checks
# =============================================================================

PYTHON ?= python3

.PHONY: code-gen code-check

# Rewrites rtl/flw_code_pkg.sv, which is committed with its generator
code-gen:
	$(PYTHON) -P scripts/gen_code.py

code-check:
	$(PYTHON) -P scripts/check_code.py
