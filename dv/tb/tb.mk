# ============================================================================
# tb.mk : top-level testbench builds and test runs
# ============================================================================

TB_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

# Coverage builds have a folder of their own, so that a binary built without
# coverage is never taken for one built with it
TB_COVERAGE       ?= 0
TB_COVERAGE_FLAGS := --coverage-line --coverage-toggle --coverage-user
TB_BUILD          := $(or $(BUILD_DIR),$(TB_ROOT)/build)/tb$(if $(filter 1,$(TB_COVERAGE)),-cov)

# ----------------------------------------------------------------------------
# Build configurations (parameter overrides of amb_top)
# ----------------------------------------------------------------------------

TB_CONFIGS_FAST := default small mixed wide

# The fast builds cover SE_PIPE 0, 1, 2 (the default) and 4, and chan3
# covers 3. The small and sigq builds hold the ends of PHASES, TP_CTRL and
# TP_OBS.
TB_PARAMS_default :=
TB_PARAMS_small   := CHAINS=8 MAX_LEN=64 PRPG_W=24 MISR_W=16 GROUPS=1 CHANNELS=1 SEEDS=4 INTERVALS=8 SE_PIPE=0 PHASES=8 TP_CTRL=64 TP_OBS=64 PWR_LIMIT=1
TB_PARAMS_mixed   := CHAINS=40 MAX_LEN=128 PRPG_W=32 MISR_W=16 GROUPS=4 CHANNELS=2 SEEDS=8 INTERVALS=16 SINGLE_CHAIN_GROUP=1 SE_PIPE=1 PHASES=3 TP_CTRL=33 TP_OBS=7 PWR_LIMIT=100
TB_PARAMS_wide    := CHAINS=64 MAX_LEN=64 PRPG_W=128 MISR_W=128 GROUPS=8 CHANNELS=16 SEEDS=16 INTERVALS=32 SE_PIPE=4
TB_PARAMS_dense   := CHAINS=1024 MAX_LEN=64 PRPG_W=24 MISR_W=16 CHANNELS=16 STORE_WORDS=1024
TB_PARAMS_big     := CHAINS=1024 MAX_LEN=16 PRPG_W=128 MISR_W=128 CHANNELS=16 STORE_WORDS=1024
TB_PARAMS_sigq    := CHAINS=24 MAX_LEN=32 PRPG_W=40 MISR_W=127 GROUPS=2 CHANNELS=2 SEEDS=4 INTERVALS=16 PHASES=1 TP_CTRL=1 TP_OBS=1
TB_PARAMS_chan3   := CHAINS=128 MAX_LEN=64 PRPG_W=64 MISR_W=64 GROUPS=4 CHANNELS=3 SEEDS=4 INTERVALS=8 SE_PIPE=3

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------

TB_CUT_SOURCES := $(TB_ROOT)/dv/tb/amb_cut_pkg.sv \
                  $(TB_ROOT)/dv/tb/amb_cut_logic.sv \
                  $(TB_ROOT)/dv/tb/amb_cut.sv

TB_SOURCES := $(TB_ROOT)/dv/tb/amb_tb_pkg.sv \
              $(TB_ROOT)/dv/tb/amb_abort_check.sv \
              $(TB_ROOT)/dv/tb/amb_tile_model.sv \
              $(TB_ROOT)/dv/tb/amb_tb_tile.sv \
              $(TB_ROOT)/dv/tb/amb_pmu_model.sv \
              $(TB_ROOT)/dv/tb/amb_cmd_snoop.sv \
              $(TB_ROOT)/dv/tb/amb_tb_checkers.sv \
              $(TB_ROOT)/dv/tb/amb_invariant_check.sv \
              $(TB_ROOT)/dv/tb/amb_tb_coverage.sv \
              $(TB_ROOT)/dv/tb/amb_result_hold_check.sv \
              $(TB_ROOT)/dv/tb/amb_tester.sv \
              $(TB_ROOT)/dv/tb/amb_tp_check.sv \
              $(TB_ROOT)/dv/tb/amb_ijtag_net.sv \
              $(TB_ROOT)/dv/tb/amb_parity_probes.sv \
              $(TB_ROOT)/dv/tb/amb_parity_check.sv \
              $(TB_ROOT)/dv/tb/amb_tb_top.sv

# The model fragment names the model's sources and its generated table
ifndef MODEL_SRCS
include $(TB_ROOT)/dv/model/model.mk
endif

TB_MODEL_LIB := $(TB_BUILD)/model/libamb_model_tb.a
TB_SVDPI     := $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd

$(TB_MODEL_LIB): $(MODEL_SRCS) $(MODEL_DPI) $(MODEL_DIR)/amb_model.h $(MODEL_POLY_H)
	@mkdir -p $(dir $@)
	cd $(dir $@) && $(MODEL_CC) -O2 -std=gnu11 -c -I$(abspath $(MODEL_DIR)) \
	  -I$(abspath $(MODEL_BUILD)) -I$(TB_SVDPI) $(abspath $(MODEL_SRCS) $(MODEL_DPI))
	ar rcs $@ $(patsubst %.c,$(dir $@)%.o,$(notdir $(MODEL_SRCS) $(MODEL_DPI)))

TB_DEPS := $(wildcard $(TB_ROOT)/rtl/*.sv $(TB_ROOT)/rtl/*.svh $(TB_ROOT)/rtl/amb.f) \
           $(TB_CUT_SOURCES) $(TB_SOURCES) $(wildcard $(TB_ROOT)/dv/tb/*.svh) $(TB_MODEL_LIB) \
           $(wildcard $(TB_ROOT)/dv/tests/cases/*.sv)

# Verilator's slow files (one-time set-up code) are most of the C++ and are
# compiled without optimisation, and the rest at -O1. Against -O2 everywhere
# this cuts the CPU time of a build by about 60% for about 15% more in the
# simulations.
TB_OPT ?= -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0

TB_VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                      --top-module amb_tb_top --timescale 1ps/1ps -O3 --x-assign fast --x-initial fast \
                      $(TB_OPT) \
                      +incdir+$(TB_ROOT)/rtl +incdir+$(TB_ROOT)/dv/tb +incdir+$(TB_ROOT)/dv/tests/cases

# Extra Verilator options of every build, after the build's defines so that
# a define given here takes precedence
TB_EXTRA_FLAGS ?=
ifeq ($(TB_COVERAGE),1)
TB_EXTRA_FLAGS += $(TB_COVERAGE_FLAGS)
endif

# Upsets reach flops inside amb_top (dv/tb/amb_parity_probes.sv). With 0 the
# probes are tied off, so that an RTL without those flops still builds, every
# test that upsets a flop fails and the store-read monitor sees no read.
TB_PARITY_PROBES ?= 1
ifeq ($(TB_PARITY_PROBES),1)
TB_EXTRA_FLAGS += +define+AMB_PARITY_PROBES
endif

tb_defines = $(foreach p,$(TB_PARAMS_$(1)),+define+AMB_$(p))

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------

.PHONY: tb-build tb-test tb-times tb-long tb-keyon tb-run tb-checker-mutants

# A failed build must not leave the previous binary to be run. Sources are
# named from the root, so that a copy of the tree (a mutant run) generates the
# same C++ and takes it from the compiler cache. Coverage builds keep full
# file names, under which the coverage report merges their data with the
# data of the unit tests.
tb_relative = $(if $(filter 1,$(TB_COVERAGE)),$(1),$(subst $(TB_ROOT)/,,$(1)))
tb_mdir     = $(abspath $(TB_BUILD))/$(1)

$(TB_BUILD)/%/Vamb_tb_top: $(TB_DEPS)
	@mkdir -p $(TB_BUILD)/$*
	@rm -f $@
	cd $(TB_ROOT) && verilator $(call tb_relative,$(TB_VERILATOR_FLAGS)) $(call tb_defines,$*) \
	  $(TB_EXTRA_FLAGS) -Mdir $(call tb_mdir,$*) \
	  '+define+AMB_ROOT="$(TB_ROOT)"' '+define+AMB_WORK="$(abspath $(TB_BUILD))/$*"' \
	  -j $(or $(TB_JOBS),4) -F $(call tb_relative,$(TB_ROOT)/rtl/amb.f) \
	  $(call tb_relative,$(TB_CUT_SOURCES) $(TB_SOURCES)) -LDFLAGS $(abspath $(TB_MODEL_LIB)) \
	  > $(call tb_mdir,$*)/build.log 2>&1 || (tail -n 40 $(call tb_mdir,$*)/build.log; exit 1)

tb-build: $(foreach c,$(TB_CONFIGS_FAST),$(TB_BUILD)/$(c)/Vamb_tb_top)

# Fast suite, also run from the project test target
tb-test:
	bash $(TB_ROOT)/dv/scripts/run_tests.sh $(TB_ROOT)/dv/tests/cases/fast.cfg

# CPU seconds of each fast-suite test in its last run with coverage, which
# run_tests.sh reads to start the longest tests first
TB_TIMES := $(TB_ROOT)/dv/tests/cases/fast.times
TB_RULE  := ============================================================================

tb-times:
	@test -s $(or $(BUILD_DIR),$(TB_ROOT)/build)/tb-cov/times.txt
	{ printf '%s\n' "# $(TB_RULE)" "# fast.times : CPU seconds per fast-suite test, written by make tb-times" \
	    "# $(TB_RULE)" "# test.build.seed  CPU seconds of the coverage build's run"; \
	  sort -k2,2nr -k1,1 $(or $(BUILD_DIR),$(TB_ROOT)/build)/tb-cov/times.txt | awk '{ printf "%-36s %s\n", $$1, $$2 }'; \
	} > $(TB_TIMES)

# Use case 1 alone: 4,096 patterns at the default build
tb-keyon: $(TB_BUILD)/default/Vamb_tb_top
	$(TB_BUILD)/default/Vamb_tb_top +TEST=keyon_full +SEED=1 +verilator+quiet | tee $(TB_BUILD)/keyon_full.log
	grep -q "^PASS keyon_full" $(TB_BUILD)/keyon_full.log

# Long runs: the largest builds and many random sessions
tb-long:
	bash $(TB_ROOT)/dv/scripts/run_tests.sh $(TB_ROOT)/dv/tests/cases/long.cfg

# One test: make tb-run TEST=smoke CFG=small SEED=1, and ARGS=+CAPTURE_MODE=los
# (or sa, loc) to run every session of the test in that capture mode
tb-run: $(TB_BUILD)/$(or $(CFG),default)/Vamb_tb_top
	$(TB_BUILD)/$(or $(CFG),default)/Vamb_tb_top +TEST=$(or $(TEST),smoke) +SEED=$(or $(SEED),1) $(ARGS)

# Deliberate one-line bugs in copies of the testbench, each of which the
# checkers must catch (dv/tb/checker_mutants.tsv). Outside CI, one build per
# row. MUTANTS=id,... or MUTANTS=build=mixed picks rows.
tb-checker-mutants:
	python3 $(TB_ROOT)/dv/tb/checker_mutants.py
