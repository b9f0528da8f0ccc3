# ============================================================================
# Makefile : Amble-LBIST build, lint and test entry points
# ============================================================================

ROOT      := $(abspath .)
BUILD_DIR ?= $(ROOT)/build
PYTHON    ?= python3
export BUILD_DIR

PIP_PACKAGES := galois==0.4.12 kyupy==0.0.5 numba==0.68.1

.PHONY: all setup lint elab test mutants ci synth pnr clean

all: ci

# ============================================================================
# Set-up
# ============================================================================

setup:
	$(PYTHON) -m pip install --quiet $(PIP_PACKAGES)

# ============================================================================
# Checks run in CI
# ============================================================================

lint:
	bash scripts/lint.sh

elab:
	bash scripts/elab.sh

test:
	bash scripts/test.sh

mutants:
	$(PYTHON) scripts/mutants.py run

ci:
	bash scripts/ci.sh

# ============================================================================
# Tables
# ============================================================================

poly-table:
	$(PYTHON) scripts/gen_poly_table.py rtl/amb_poly_table.svh

# ============================================================================
# Fragments of the verification environment
# ============================================================================

-include dv/model/model.mk
-include dv/tb/tb.mk
-include dv/fault/fault.mk
-include dv/fault/diag.mk
-include syn/syn.mk

# Coverage sample and diagnosis sample, run one after the other because they
# share the fault flow's inputs
.PHONY: fault-ci
fault-ci:
	@status=0; \
	$(MAKE) --no-print-directory -s fault-coverage-ci || status=1; \
	$(MAKE) --no-print-directory -s diag-ci || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD_DIR)
