# ============================================================================
# cut_selftest.mk : CUT model self-test and gate mapping
# ============================================================================
#
# Paths are relative to the repository root. Include this file from the top
# Makefile, or run it alone:
#   make -f dv/tb/cut_selftest/cut_selftest.mk cut-selftest cut-netlist

CUT_BUILD ?= $(or $(BUILD_DIR),build)/cut
CUT_LANES ?= 12

CUT_SOURCES := dv/tb/cut_selftest/amb_cut_tb.vlt \
               rtl/amb_pkg.sv \
               dv/tb/amb_cut_pkg.sv \
               dv/tb/amb_cut_logic.sv \
               dv/tb/amb_cut.sv \
               dv/tb/cut_selftest/amb_cut_tb.sv

CUT_VFLAGS := --binary -j 4 --timing --assert -Wall --timescale 1ns/1ps -Irtl --top-module amb_cut_tb

# Builds and their parameters
CUT_CONFIGS         := c8 c256 c1024 c8_short
CUT_PARAMS_c8       := -GCHAINS=8 -GGROUPS=8 -GTP_CTRL=64 -GTP_OBS=64
CUT_PARAMS_c256     := -GCHAINS=256 -GGROUPS=8
CUT_PARAMS_c1024    := -GCHAINS=1024 -GGROUPS=5 -GUNEVEN=1 -GMAX_LEN=4096 -GTP_CTRL=1 -GTP_OBS=1
CUT_PARAMS_c8_short := -GCHAINS=8 -GGROUPS=1 -GMAX_LEN=16

.PHONY: cut-selftest cut-netlist

$(CUT_BUILD)/%/Vamb_cut_tb: $(CUT_SOURCES)
	@mkdir -p $(CUT_BUILD)/$*
	verilator $(CUT_VFLAGS) $(CUT_PARAMS_$*) -Mdir $(CUT_BUILD)/$* -o Vamb_cut_tb $(CUT_SOURCES)

# Every build must pass, and X values must follow +amb_cut_seed alone. Each
# build and run is a target of its own, so that they all run side by side.
# The logs of a previous run are removed first, so that every run checks
# again.
CUT_MAKEFILE := $(lastword $(MAKEFILE_LIST))
CUT_JOBS     ?= $(shell nproc)
CUT_LOGS     := $(foreach config,$(CUT_CONFIGS),$(CUT_BUILD)/$(config).log)

# X digests of three runs of c256: the simulator seed must not change the X
# values, and the CUT seed must
CUT_SEED_RUNS   := a b c
CUT_SEED_ARGS_a := +amb_cut_seed=5 +verilator+seed+1
CUT_SEED_ARGS_b := +amb_cut_seed=5 +verilator+seed+2
CUT_SEED_ARGS_c := +amb_cut_seed=6
CUT_DIGESTS     := $(foreach run,$(CUT_SEED_RUNS),$(CUT_BUILD)/digest_$(run).txt)

$(CUT_BUILD)/%.log: $(CUT_BUILD)/%/Vamb_cut_tb
	@$< > $@.run 2>&1 || { tail -20 $@.run; exit 1; }
	@grep -q "amb_cut_tb: PASS" $@.run
	@mv $@.run $@
	@echo "cut $*: PASS"

$(CUT_BUILD)/digest_%.txt: $(CUT_BUILD)/c256/Vamb_cut_tb
	@$< $(CUT_SEED_ARGS_$*) > $(CUT_BUILD)/seed_$*.log 2>&1
	@grep -q "amb_cut_tb: PASS" $(CUT_BUILD)/seed_$*.log
	@grep "x digest" $(CUT_BUILD)/seed_$*.log > $@

.PHONY: cut-runs
cut-runs: $(CUT_LOGS) $(CUT_DIGESTS)

cut-selftest:
	@rm -f $(CUT_LOGS) $(CUT_DIGESTS)
	@$(MAKE) --no-print-directory -s -j $(CUT_JOBS) -f $(CUT_MAKEFILE) cut-runs
	@cmp -s $(CUT_BUILD)/digest_a.txt $(CUT_BUILD)/digest_b.txt \
	  || { echo "cut: X values follow the simulator seed"; exit 1; }
	@! cmp -s $(CUT_BUILD)/digest_a.txt $(CUT_BUILD)/digest_c.txt \
	  || { echo "cut: X values ignore +amb_cut_seed"; exit 1; }
	@echo "cut seed: PASS"

cut-netlist:
	@mkdir -p $(CUT_BUILD)
	TMPDIR=/tmp yosys -q -l $(CUT_BUILD)/netlist_$(CUT_LANES).log \
	  -p "read_slang -G LANES=$(CUT_LANES) dv/tb/amb_cut_logic.sv; \
	      script dv/scripts/cut_netlist.ys; \
	      write_verilog -noattr -noexpr $(CUT_BUILD)/amb_cut_gates_$(CUT_LANES).v"
	@grep -E "^ +[0-9]+ +cells$$" $(CUT_BUILD)/netlist_$(CUT_LANES).log | tail -1
