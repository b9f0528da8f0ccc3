# ============================================================================
# fault.mk : kyupy stuck-at coverage and diagnosis expectations
# ============================================================================

FAULT_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
FAULT_BUILD := $(or $(BUILD_DIR),$(FAULT_ROOT)/build)/fault

ifndef MODEL_LIB
include $(FAULT_ROOT)/dv/model/model.mk
endif

# Default testbench build
FAULT_CHAINS  ?= 256
FAULT_GROUPS  ?= 8
FAULT_MAX_LEN ?= 512

# The CI run takes a fixed sample of the fault list at the full pattern count
FAULT_SAMPLE ?= 10000
FAULT_SEED   ?= 1

FAULT_REPLAY  := $(FAULT_BUILD)/replay/Vamb_cut_replay_tb
FAULT_TABLE   := $(FAULT_BUILD)/stitching.txt
FAULT_NETLIST := $(FAULT_BUILD)/amb_cut_gates.v

# Written by fault-diag for the gate-level diagnosis test
FAULT_DIAG    := $(FAULT_BUILD)/diag_expect.txt

FAULT_REPLAY_SOURCES := $(FAULT_ROOT)/dv/tb/cut_selftest/amb_cut_tb.vlt \
                        $(FAULT_ROOT)/rtl/amb_pkg.sv \
                        $(FAULT_ROOT)/dv/tb/amb_cut_pkg.sv \
                        $(FAULT_ROOT)/dv/tb/amb_cut_logic.sv \
                        $(FAULT_ROOT)/dv/tb/amb_cut.sv \
                        $(FAULT_ROOT)/dv/tb/cut_selftest/amb_cut_replay_tb.sv

# Numba kernels and Python bytecode stay in the build folder, the kernels in
# one folder per target because fault-ci runs two targets at once
FAULT_RUN = cd $(FAULT_ROOT)/dv/fault && TMPDIR=/tmp NUMBA_CACHE_DIR=$(FAULT_BUILD)/numba/$@ \
            PYTHONPYCACHEPREFIX=$(FAULT_BUILD)/pycache \
            $(or $(PYTHON),python3) fault_run.py --table $(FAULT_TABLE) \
            --netlist $(FAULT_NETLIST) --model $(abspath $(MODEL_LIB)) \
            --replay $(FAULT_REPLAY) --out $(FAULT_BUILD) --seed $(FAULT_SEED)

.PHONY: fault-inputs fault-prepare fault-crosscheck fault-coverage fault-coverage-ci fault-diag

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------

$(FAULT_REPLAY): $(FAULT_REPLAY_SOURCES)
	@mkdir -p $(dir $@)
	@rm -f $@
	verilator --binary -j $(or $(TB_JOBS),2) --timing --assert -Wall --timescale 1ns/1ps \
	  -I$(FAULT_ROOT)/rtl --top-module amb_cut_replay_tb -GCHAINS=$(FAULT_CHAINS) \
	  -GGROUPS=$(FAULT_GROUPS) -GMAX_LEN=$(FAULT_MAX_LEN) -Mdir $(dir $@) \
	  -o Vamb_cut_replay_tb $(FAULT_REPLAY_SOURCES) > $(FAULT_BUILD)/replay.log 2>&1

$(FAULT_TABLE): $(FAULT_REPLAY)
	$(FAULT_REPLAY) +table=$@ > $(FAULT_BUILD)/table.log
	@grep -q '^build ' $@

# The lane count follows the stitching, as in the testbench. The table is
# rewritten with every replay build, so it only orders the netlist.
$(FAULT_NETLIST): $(FAULT_ROOT)/dv/tb/amb_cut_logic.sv $(FAULT_ROOT)/dv/tb/amb_cut_pkg.sv \
                  $(FAULT_ROOT)/dv/scripts/cut_netlist.ys | $(FAULT_TABLE)
	@rm -f $@
	lanes=$$(awk '$$1 == "build" { print $$5 }' $(FAULT_TABLE)); \
	cd $(FAULT_ROOT) && TMPDIR=/tmp yosys -q -l $(FAULT_BUILD)/netlist.log \
	  -p "read_slang -G LANES=$$lanes dv/tb/amb_cut_logic.sv; \
	      script dv/scripts/cut_netlist.ys; \
	      write_verilog -noattr -noexpr $@"

fault-inputs: $(FAULT_NETLIST) $(MODEL_LIB)

# A build failure is reported as a FAIL line
FAULT_PREPARE = @mkdir -p $(FAULT_BUILD); \
	$(MAKE) --no-print-directory -f $(FAULT_ROOT)/dv/fault/fault.mk -C $(FAULT_ROOT) \
	  fault-inputs > $(FAULT_BUILD)/inputs.log 2>&1 \
	  || { tail -n 20 $(FAULT_BUILD)/inputs.log; \
	       echo "FAIL fault-inputs (see $(FAULT_BUILD)/inputs.log)"; exit 1; }

fault-prepare:
	$(FAULT_PREPARE)

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------

fault-crosscheck:
	$(FAULT_PREPARE)
	@$(FAULT_RUN) crosscheck --modes k1,plain --patterns 64

fault-coverage-ci:
	$(FAULT_PREPARE)
	@status=0; \
	$(FAULT_RUN) crosscheck --modes k1,plain --patterns 64 || status=1; \
	$(FAULT_RUN) coverage --modes plain,k1 --patterns 4096 --sample $(FAULT_SAMPLE) \
	  || status=1; \
	exit $$status

# The whole fault list, outside CI (about two hours on one core)
fault-coverage:
	$(FAULT_PREPARE)
	@$(FAULT_RUN) coverage --modes plain,k1,k2,k3,k4 --patterns 4096

fault-diag:
	$(FAULT_PREPARE)
	@$(FAULT_RUN) diagnosis --faults 200 --undetected 8
