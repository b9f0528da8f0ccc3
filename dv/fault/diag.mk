# ============================================================================
# diag.mk : diagnosis runs on the gate-level CUT
# ============================================================================

DIAG_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

ifndef TB_ROOT
include $(DIAG_ROOT)/dv/tb/tb.mk
endif
ifndef FAULT_DIAG
include $(DIAG_ROOT)/dv/fault/fault.mk
endif

DIAG_BUILD := $(abspath $(or $(BUILD_DIR),$(DIAG_ROOT)/build))/diag
DIAG_SIM   := $(DIAG_BUILD)/sim/Vamb_tb_top

# The fault sites come from the fault lines of the sites file or of a full
# table. The netlist is the kyupy flow's, made for the default testbench
# build (256 chains, MAX_LEN 512).
DIAG_SITES ?= $(FAULT_SITES)

# The netlist C++ is huge, and -O1 compiles it three times faster than -O2
# with no loss in simulation speed
DIAG_CFLAGS := -CFLAGS -O1

# ----------------------------------------------------------------------------
# Generated sources
# ----------------------------------------------------------------------------

# The behavioural logic stays in the build under another name for the goldens
$(DIAG_BUILD)/amb_cut_logic_ref.sv: $(DIAG_ROOT)/dv/tb/amb_cut_logic.sv
	@mkdir -p $(dir $@)
	sed 's/^module amb_cut_logic /module amb_cut_logic_ref /' $< > $@
	@grep -q '^module amb_cut_logic_ref ' $@ || { echo "module header not found in $<"; rm -f $@; exit 1; }

$(DIAG_BUILD)/amb_cut_gates.sv: $(FAULT_NETLIST) $(DIAG_SITES) $(DIAG_ROOT)/dv/fault/gate_cut.py
	@mkdir -p $(dir $@)
	python3 $(DIAG_ROOT)/dv/fault/gate_cut.py $(FAULT_NETLIST) $(DIAG_SITES) $@

# ----------------------------------------------------------------------------
# Gate-level testbench
# ----------------------------------------------------------------------------

DIAG_CUT_SOURCES := $(TB_ROOT)/dv/tb/amb_cut_pkg.sv \
                    $(DIAG_BUILD)/amb_cut_logic_ref.sv \
                    $(DIAG_BUILD)/amb_cut_gates.sv \
                    $(DIAG_ROOT)/dv/fault/amb_cut_logic_gates.sv \
                    $(TB_ROOT)/dv/tb/amb_cut.sv

$(DIAG_SIM): $(TB_DEPS) $(DIAG_CUT_SOURCES)
	@mkdir -p $(dir $@)
	@rm -f $@
	verilator $(TB_VERILATOR_FLAGS) $(DIAG_CFLAGS) --output-split-cfuncs 1000 +define+AMB_GATE_CUT \
	  '+define+AMB_ROOT="$(TB_ROOT)"' '+define+AMB_WORK="$(DIAG_BUILD)/sim"' \
	  -Mdir $(dir $@) -j $(or $(TB_JOBS),4) -F $(TB_ROOT)/rtl/amb.f $(DIAG_CUT_SOURCES) $(TB_SOURCES) \
	  -LDFLAGS $(TB_MODEL_LIB) > $(dir $@)build.log 2>&1 \
	  || (tail -n 40 $(dir $@)build.log; exit 1)

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------

.PHONY: diag-build diag diag-ci bisect bisect-ci

diag-build: $(DIAG_SIM)

# Every fault of the table, split over two simulations
diag:
	bash $(DIAG_ROOT)/dv/fault/diag_run.sh full

# Every tenth fault and every undetected one. The gate-level build is most of
# the run, so it compiles with a job per core unless TB_JOBS is given.
diag-ci:
	TB_JOBS=$${TB_JOBS:-$$(nproc)} bash $(DIAG_ROOT)/dv/fault/diag_run.sh ci

# A session and a bisection run for every fault of the diagnosis sites,
# split over two simulations
bisect:
	bash $(DIAG_ROOT)/dv/fault/bisect_run.sh full

# The first six faults of the sites, on the build that diag-ci leaves
bisect-ci:
	TB_JOBS=$${TB_JOBS:-$$(nproc)} bash $(DIAG_ROOT)/dv/fault/bisect_run.sh ci
