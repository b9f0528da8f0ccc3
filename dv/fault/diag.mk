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

DIAG_BUILD := $(or $(BUILD_DIR),$(DIAG_ROOT)/build)/diag
DIAG_SIM   := $(DIAG_BUILD)/sim/Vamb_tb_top
DIAG_TABLE ?= $(FAULT_DIAG)

# The netlist is the default testbench build's CUT (256 chains, MAX_LEN 512)
DIAG_LANES := 12

# ----------------------------------------------------------------------------
# Generated sources
# ----------------------------------------------------------------------------

$(DIAG_BUILD)/amb_cut_gates.v: $(DIAG_ROOT)/dv/tb/amb_cut_logic.sv $(DIAG_ROOT)/dv/scripts/cut_netlist.ys
	@mkdir -p $(dir $@)
	@rm -f $@
	cd $(DIAG_ROOT) && TMPDIR=/tmp yosys -q -l $(DIAG_BUILD)/netlist.log \
	  -p "read_slang -G LANES=$(DIAG_LANES) dv/tb/amb_cut_logic.sv; \
	      script dv/scripts/cut_netlist.ys; \
	      write_verilog -noattr -noexpr $@"

# The behavioural logic stays in the build under another name for the goldens
$(DIAG_BUILD)/amb_cut_logic_ref.sv: $(DIAG_ROOT)/dv/tb/amb_cut_logic.sv
	@mkdir -p $(dir $@)
	sed 's/^module amb_cut_logic /module amb_cut_logic_ref /' $< > $@
	@grep -q '^module amb_cut_logic_ref ' $@ || { echo "module header not found in $<"; rm -f $@; exit 1; }

$(DIAG_BUILD)/amb_cut_gates.sv: $(DIAG_BUILD)/amb_cut_gates.v $(DIAG_TABLE) $(DIAG_ROOT)/dv/fault/gate_cut.py
	python3 $(DIAG_ROOT)/dv/fault/gate_cut.py $< $(DIAG_TABLE) $@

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
	verilator $(TB_VERILATOR_FLAGS) --output-split-cfuncs 1000 +define+AMB_GATE_CUT -Mdir $(dir $@) \
	  -j $(or $(TB_JOBS),4) -F $(TB_ROOT)/rtl/amb.f $(DIAG_CUT_SOURCES) $(TB_SOURCES) \
	  -LDFLAGS $(TB_MODEL_LIB) > $(dir $@)build.log 2>&1 \
	  || (tail -n 40 $(dir $@)build.log; exit 1)

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------

.PHONY: diag-build diag diag-ci

diag-build: $(DIAG_SIM)

# Every fault of the table, split over two simulations
diag:
	bash $(DIAG_ROOT)/dv/fault/diag_run.sh full

# Every tenth fault and every undetected one. The gate-level build is most of
# the run, so it compiles with a job per core.
diag-ci:
	TB_JOBS=$$(nproc) bash $(DIAG_ROOT)/dv/fault/diag_run.sh ci
