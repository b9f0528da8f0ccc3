# ============================================================================
# Makefile : Amble-LBIST build, lint and test entry points
# ============================================================================

ROOT      := $(abspath .)
BUILD_DIR ?= $(ROOT)/build
PYTHON    ?= python3
export BUILD_DIR

PIP_PACKAGES := galois==0.4.12 kyupy==0.0.5 numba==0.68.1

.PHONY: all setup lint elab test mutants ci synth pnr clean format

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
# Formatting
# ============================================================================

# The package is left out because Verible does not align its localparams
FORMAT_FLAGS := --indentation_spaces=2 \
                --port_declarations_indentation=indent --formal_parameters_indentation=indent \
                --named_parameter_indentation=indent --named_port_indentation=indent \
                --port_declarations_alignment=align --module_net_variable_alignment=align \
                --assignment_statement_alignment=align --formal_parameters_alignment=align \
                --named_parameter_alignment=align --named_port_alignment=align \
                --struct_union_members_alignment=align --case_items_alignment=align \
                --enum_assignment_statement_alignment=align

format:
	verible-verilog-format $(FORMAT_FLAGS) --inplace $(filter-out rtl/amb_pkg.sv,$(wildcard rtl/*.sv))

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
-include dv/gate/gate.mk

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
