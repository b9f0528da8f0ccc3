# ============================================================================
# fault.mk : kyupy fault coverage and diagnosis expectations
# ============================================================================

FAULT_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
FAULT_BUILD := $(abspath $(or $(BUILD_DIR),$(FAULT_ROOT)/build))/fault

ifndef MODEL_LIB
include $(FAULT_ROOT)/dv/model/model.mk
endif

# Default testbench build
FAULT_CHAINS  ?= 256
FAULT_GROUPS  ?= 8
FAULT_MAX_LEN ?= 512

# The CI runs take fixed samples of the fault list at the full pattern count
FAULT_SAMPLE            ?= 10000
FAULT_TRANSITION_SAMPLE ?= 2000
FAULT_SEED              ?= 1

# Transition faults: plain, k = 1 without and with 20% non-shift chains
FAULT_TRANSITION_MODES := plain,k1h0,k1

# Test-point phases for 4,096 patterns, start:control enables:observe
# enables in hex. Phase 0 and phase 3 have no control points, phases 1 and 2
# enable half of them each, and every phase observes.
FAULT_PHASES ?= 0:0:ffff,2048:00ff:ffff,2731:ff00:ffff,3414:0:ffff

FAULT_REPLAY  := $(FAULT_BUILD)/replay/Vamb_cut_replay_tb
FAULT_TABLE   := $(FAULT_BUILD)/stitching.txt
FAULT_NETLIST := $(FAULT_BUILD)/amb_cut_gates.v
FAULT_SITE_NETLIST := $(FAULT_BUILD)/amb_cut_sites.v
FAULT_KERNELS := $(FAULT_BUILD)/kernels
FAULT_READY   := $(FAULT_BUILD)/ready

# Written by fault-diag-sites and fault-diag for the gate-level diagnosis test
FAULT_SITES   := $(FAULT_BUILD)/diag_sites.txt
FAULT_DIAG    := $(FAULT_BUILD)/diag_expect.txt

# Session of bisect_expect.txt, which fault-bisect writes for the bisection
# runs on the same gate-level build: k = 1 with 20% non-shift chains, 96
# patterns in 8 intervals of 12, so that a run takes at most five short
# replays. FAULT_BISECT_FAULTS takes the leading faults of the sites file, 0
# all of them.
FAULT_BISECT_PATTERNS ?= 96
FAULT_BISECT_INTERVAL ?= 12
FAULT_BISECT_FAULTS   ?= 0

FAULT_REPLAY_SOURCES := $(FAULT_ROOT)/dv/tb/cut_selftest/amb_cut_tb.vlt \
                        $(FAULT_ROOT)/rtl/amb_pkg.sv \
                        $(FAULT_ROOT)/dv/tb/amb_cut_pkg.sv \
                        $(FAULT_ROOT)/dv/tb/amb_cut_logic.sv \
                        $(FAULT_ROOT)/dv/tb/amb_cut.sv \
                        $(FAULT_ROOT)/dv/tb/cut_selftest/amb_cut_replay_tb.sv

FAULT_PYTHON := $(addprefix $(FAULT_ROOT)/dv/fault/,fault_run.py cut_model.py session.py \
                  two_vector.py gate_cut.py)

# Every run shares the numba kernels and the pickled netlist made by the
# kernels and ready steps, which no run rewrites
FAULT_RUN = cd $(FAULT_ROOT)/dv/fault && TMPDIR=/tmp NUMBA_CACHE_DIR=$(FAULT_BUILD)/numba \
            PYTHONPYCACHEPREFIX=$(FAULT_BUILD)/pycache \
            $(or $(PYTHON),python3) fault_run.py --table $(FAULT_TABLE) \
            --netlist $(FAULT_NETLIST) --model $(abspath $(MODEL_LIB)) \
            --replay $(FAULT_REPLAY) --out $(FAULT_BUILD) --seed $(FAULT_SEED) \
            --phases $(FAULT_PHASES)

.PHONY: fault-inputs fault-prepare fault-crosscheck fault-coverage fault-coverage-ci \
        fault-transition fault-transition-ci fault-diag-sites fault-diag fault-tp-sites \
        fault-bisect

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

# The lane count and the test-point sites follow the stitching, as in the
# testbench. The table is rewritten with every replay build, so it only
# orders the netlist.
FAULT_FLOW_SOURCES := dv/tb/amb_cut_logic.sv dv/fault/amb_cut_flow_logic.sv

$(FAULT_NETLIST): $(FAULT_ROOT)/dv/tb/amb_cut_logic.sv $(FAULT_ROOT)/dv/tb/amb_cut_pkg.sv \
                  $(FAULT_ROOT)/dv/fault/amb_cut_flow_logic.sv \
                  $(FAULT_ROOT)/dv/scripts/cut_netlist.ys | $(FAULT_TABLE)
	@rm -f $@
	set -- $$(awk '$$1 == "build" { print $$5 } $$1 == "tp" { print $$2, $$3, $$4, $$5, $$6 }' \
	  $(FAULT_TABLE)); \
	cd $(FAULT_ROOT) && TMPDIR=/tmp yosys -q -l $(FAULT_BUILD)/netlist.log \
	  -p "read_slang -G LANES=$$1 -G TP_CTRL=$$2 -G TP_OBS=$$3 -G CTRL_SITE=2048'h$$4 \
	        -G CTRL_ONE=256'h$$5 -G OBS_SITE=2048'h$$6 $(FAULT_FLOW_SOURCES); \
	      script dv/scripts/cut_netlist.ys; \
	      write_verilog -noattr -noexpr $@"

# Every site with an AND point, an OR point and an observe cell, for the site
# ranking
$(FAULT_SITE_NETLIST): $(FAULT_ROOT)/dv/tb/amb_cut_logic.sv \
                       $(FAULT_ROOT)/dv/fault/amb_cut_flow_logic.sv \
                       $(FAULT_ROOT)/dv/scripts/cut_netlist.ys | $(FAULT_TABLE)
	@rm -f $@
	lanes=$$(awk '$$1 == "build" { print $$5 }' $(FAULT_TABLE)); \
	sites=$$((lanes * 8 + 1)); \
	ctrl=$$(for s in $$(seq $$((sites - 1)) -1 0); do printf '%02x%02x' $$s $$s; done); \
	observe=$$(for s in $$(seq $$((sites - 1)) -1 0); do printf '%02x' $$s; done); \
	ones=$$(for s in $$(seq 1 $$sites); do printf '10'; done); \
	cd $(FAULT_ROOT) && TMPDIR=/tmp yosys -q -l $(FAULT_BUILD)/site_netlist.log \
	  -p "read_slang -G LANES=$$lanes -G TP_CTRL=$$((2 * sites)) -G TP_OBS=$$sites \
	        -G CTRL_SITE=2048'h$$ctrl -G CTRL_ONE=256'b$$ones -G OBS_SITE=2048'h$$observe \
	        $(FAULT_FLOW_SOURCES); \
	      script dv/scripts/cut_netlist.ys; \
	      write_verilog -noattr -noexpr $@"

# The kernels take about a minute to compile and need no input, so they are
# compiled while the netlist is made
$(FAULT_KERNELS): $(FAULT_PYTHON)
	@mkdir -p $(dir $@)
	@rm -f $@
	$(FAULT_RUN) kernels > $(FAULT_BUILD)/kernels.log 2>&1 || { cat $(FAULT_BUILD)/kernels.log; exit 1; }
	@touch $@

$(FAULT_READY): $(FAULT_KERNELS) $(FAULT_NETLIST) $(FAULT_TABLE) $(MODEL_LIB) $(FAULT_PYTHON)
	@rm -f $@
	$(FAULT_RUN) prepare > $(FAULT_BUILD)/ready.log 2>&1 || { cat $(FAULT_BUILD)/ready.log; exit 1; }
	@touch $@

fault-inputs: $(FAULT_READY)

# A build failure is reported as a FAIL line
FAULT_PREPARE = @mkdir -p $(FAULT_BUILD); \
	$(MAKE) --no-print-directory -j 2 -f $(FAULT_ROOT)/dv/fault/fault.mk -C $(FAULT_ROOT) \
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
	@$(FAULT_RUN) crosscheck --modes k1,plain,k1tp --patterns 64

# Cross-check and stuck-at sample side by side. The cross-check of k1tp
# scales the phase starts to its 64 patterns, and the coverage with test
# points is left to fault-coverage to keep the CI step short.
fault-coverage-ci:
	$(FAULT_PREPARE)
	@status=0; \
	$(FAULT_RUN) crosscheck --modes k1,plain,k1tp --patterns 64 > $(FAULT_BUILD)/crosscheck.log 2>&1 & \
	crosscheck=$$!; \
	$(FAULT_RUN) coverage --modes plain,k1 --patterns 4096 --sample $(FAULT_SAMPLE) \
	  > $(FAULT_BUILD)/coverage-ci.log 2>&1 || status=1; \
	wait $$crosscheck || status=1; \
	cat $(FAULT_BUILD)/crosscheck.log $(FAULT_BUILD)/coverage-ci.log; \
	exit $$status

# The whole fault list, outside CI, or a sample of FAULT_COVERAGE_SAMPLE
# faults. Two runs share the cores, each with plain mode as its baseline.
FAULT_COVERAGE_SAMPLE ?= 0

fault-coverage:
	$(FAULT_PREPARE)
	@status=0; \
	$(FAULT_RUN) coverage --modes plain,k2,k3,k4 --patterns 4096 \
	  --sample $(FAULT_COVERAGE_SAMPLE) > $(FAULT_BUILD)/coverage-k234.log 2>&1 & \
	others=$$!; \
	$(FAULT_RUN) coverage --modes plain,k1,k1tp --patterns 4096 \
	  --sample $(FAULT_COVERAGE_SAMPLE) > $(FAULT_BUILD)/coverage-k1.log 2>&1 || status=1; \
	wait $$others || status=1; \
	cat $(FAULT_BUILD)/coverage-k1.log $(FAULT_BUILD)/coverage-k234.log; \
	exit $$status

# Ranked test-point sites of the default build, outside CI
fault-tp-sites:
	$(FAULT_PREPARE)
	@$(MAKE) --no-print-directory -f $(FAULT_ROOT)/dv/fault/fault.mk -C $(FAULT_ROOT) \
	  $(FAULT_SITE_NETLIST) > $(FAULT_BUILD)/site_netlist_make.log 2>&1 \
	  || { tail -n 20 $(FAULT_BUILD)/site_netlist_make.log; echo "FAIL fault-tp-sites netlist"; exit 1; }
	@$(FAULT_RUN) tp-sites --patterns 4096 --site-netlist $(FAULT_SITE_NETLIST)

# Transition-fault figures are reported, not checked. The CI sample of each
# capture mode runs beside the check against the tick-by-tick replay, which
# can fail.
fault-transition-ci:
	$(FAULT_PREPARE)
	@status=0; \
	$(FAULT_RUN) transition-check --modes $(FAULT_TRANSITION_MODES) --patterns 256 --faults 16 \
	  > $(FAULT_BUILD)/transition-check.log 2>&1 & \
	check=$$!; \
	$(FAULT_RUN) transition --modes $(FAULT_TRANSITION_MODES) --captures loc --patterns 4096 \
	  --sample $(FAULT_TRANSITION_SAMPLE) > $(FAULT_BUILD)/transition-ci-loc.log 2>&1 & \
	loc=$$!; \
	$(FAULT_RUN) transition --modes $(FAULT_TRANSITION_MODES) --captures los --patterns 4096 \
	  --sample $(FAULT_TRANSITION_SAMPLE) > $(FAULT_BUILD)/transition-ci-los.log 2>&1 || status=1; \
	wait $$check || status=1; \
	wait $$loc || status=1; \
	cat $(FAULT_BUILD)/transition-check.log $(FAULT_BUILD)/transition-ci-loc.log \
	  $(FAULT_BUILD)/transition-ci-los.log; \
	exit $$status

# The whole fault list, outside CI, one capture mode per core
fault-transition:
	$(FAULT_PREPARE)
	@status=0; \
	$(FAULT_RUN) transition --modes $(FAULT_TRANSITION_MODES) --captures loc --patterns 4096 \
	  > $(FAULT_BUILD)/transition-loc.log 2>&1 & \
	loc=$$!; \
	$(FAULT_RUN) transition --modes $(FAULT_TRANSITION_MODES) --captures los --patterns 4096 \
	  > $(FAULT_BUILD)/transition-los.log 2>&1 || status=1; \
	wait $$loc || status=1; \
	cat $(FAULT_BUILD)/transition-loc.log $(FAULT_BUILD)/transition-los.log; \
	exit $$status

fault-diag-sites:
	$(FAULT_PREPARE)
	@$(FAULT_RUN) diagnosis-sites --faults 200 --undetected 8

fault-diag:
	$(FAULT_PREPARE)
	@$(FAULT_RUN) diagnosis --faults 200 --undetected 8

fault-bisect:
	$(FAULT_PREPARE)
	@$(FAULT_RUN) bisection --sites $(FAULT_SITES) --patterns $(FAULT_BISECT_PATTERNS) \
	  --interval-length $(FAULT_BISECT_INTERVAL) --faults $(FAULT_BISECT_FAULTS)
