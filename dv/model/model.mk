# ============================================================================
# model.mk : reference model build, self-test and galois checks
# ============================================================================

MODEL_ROOT   := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
MODEL_DIR    := $(MODEL_ROOT)/dv/model
MODEL_BUILD  := $(or $(BUILD_DIR),$(MODEL_ROOT)/build)/model
MODEL_CC     ?= gcc
MODEL_CFLAGS := -O2 -std=gnu11 -Wall -Wextra -I$(MODEL_DIR) -I$(MODEL_BUILD)

# Sources for a testbench build, which also needs $(MODEL_POLY_H) and
# -I$(MODEL_BUILD) in its C flags
MODEL_SRCS   := $(MODEL_DIR)/amb_model.c
MODEL_DPI    := $(MODEL_DIR)/amb_model_dpi.c
MODEL_POLY_H := $(MODEL_BUILD)/amb_poly_table.h
MODEL_LIB    := $(MODEL_BUILD)/libamb_model.so
MODEL_TEST   := $(MODEL_BUILD)/test_model
MODEL_SWEEP  := $(MODEL_BUILD)/topup_sweep
MODEL_DPI_O  := $(MODEL_BUILD)/amb_model_dpi.o
MODEL_CXX    ?= g++
SVDPI_DIR    := $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd

.PHONY: model-selftest galois ps-separation topup-sweep topup-sweep-ci

# ----------------------------------------------------------------------------
# Polynomial table
# ----------------------------------------------------------------------------

# The model reads the same default polynomials as the RTL.
$(MODEL_POLY_H): $(MODEL_ROOT)/rtl/amb_poly_table.svh
	@mkdir -p $(MODEL_BUILD)
	sed -n 's/^ *\([0-9][0-9]*\): return 128.h\([0-9a-fA-F]*\);.*/  {\1, "\2"},/p' $< > $@
	@test -s $@ || { echo "no polynomial rows in $<"; rm -f $@; exit 1; }

# ----------------------------------------------------------------------------
# Self-test and shared library
# ----------------------------------------------------------------------------

$(MODEL_TEST): $(MODEL_SRCS) $(MODEL_DIR)/test_model.c $(MODEL_DIR)/amb_model.h $(MODEL_POLY_H)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(MODEL_SRCS) $(MODEL_DIR)/test_model.c

$(MODEL_LIB): $(MODEL_SRCS) $(MODEL_DIR)/amb_model.h $(MODEL_POLY_H)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -fPIC -shared -o $@ $(MODEL_SRCS)

# Verilator compiles the model and its DPI wrappers as C++
$(MODEL_DPI_O): $(MODEL_SRCS) $(MODEL_DPI) $(MODEL_DIR)/amb_model.h $(MODEL_POLY_H)
	@test -f $(SVDPI_DIR)/svdpi.h || { echo "svdpi.h not found, verilator is needed"; exit 1; }
	$(MODEL_CXX) -O2 -Wall -x c++ -I$(MODEL_DIR) -I$(MODEL_BUILD) -I$(SVDPI_DIR) -c $(MODEL_SRCS) -o $(MODEL_BUILD)/amb_model_cxx.o
	$(MODEL_CXX) -O2 -Wall -x c++ -I$(MODEL_DIR) -I$(MODEL_BUILD) -I$(SVDPI_DIR) -c $(MODEL_DPI) -o $@

model-selftest: $(MODEL_TEST) $(MODEL_DPI_O)
	$(MODEL_TEST)

galois: $(MODEL_LIB)
	python3 $(MODEL_ROOT)/dv/scripts/check_galois.py --lib $(MODEL_LIB) --table $(MODEL_ROOT)/rtl/amb_poly_table.svh

# ----------------------------------------------------------------------------
# Phase-shifter separation of the tested builds
# ----------------------------------------------------------------------------

# Every build of syn/builds.txt and of the testbench, one row per PRPG_W and
# CHAINS, and the rows of the specification's table that no build uses. A
# build that overrides neither has the defaults of amb_top.
PS_WINDOW   := 4096
PS_DEFAULTS := PRPG_W=64 CHAINS=256
PS_EXTRA    := PRPG_W=128 CHAINS=8

ps-separation: $(MODEL_TEST)
	@builds=$$( { grep -v '^#' $(MODEL_ROOT)/syn/builds.txt | cut -d' ' -f2- ; \
	              sed -n 's/^TB_PARAMS_[a-z]* *:=//p' $(MODEL_ROOT)/dv/tb/tb.mk ; \
	              echo "$(PS_EXTRA)" ; } | \
	            awk '{ line = "$(PS_DEFAULTS) " $$0; n = split(line, field, " "); \
	                   for (i = 1; i <= n; i++) { split(field[i], kv, "="); value[kv[1]] = kv[2] } \
	                   print value["PRPG_W"] ":" value["CHAINS"] }' | \
	            sort -u -t: -k1,1n -k2,2n ); \
	test -n "$$builds" || { echo "no builds found"; exit 1; }; \
	$(MODEL_TEST) --separation $(PS_WINDOW) $$builds

# ----------------------------------------------------------------------------
# Top-up encoding sweep
# ----------------------------------------------------------------------------

# Rows run in parallel, one process each. TOPUP_JOBS can be lowered on a
# shared machine.
TOPUP_JOBS        ?= $(shell nproc 2>/dev/null || echo 1)
TOPUP_CUBES       ?= 1000
TOPUP_LONG_CUBES  ?= 200
TOPUP_CI_CUBES    ?= 1000
TOPUP_CI_LONG     ?= 100

$(MODEL_SWEEP): $(MODEL_SRCS) $(MODEL_DIR)/topup_sweep.c $(MODEL_DIR)/amb_model.h $(MODEL_POLY_H)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(MODEL_SRCS) $(MODEL_DIR)/topup_sweep.c

topup-sweep: $(MODEL_SWEEP)
	bash $(MODEL_DIR)/topup_sweep.sh full $(MODEL_SWEEP) $(TOPUP_CUBES) $(TOPUP_LONG_CUBES) \
	  $(TOPUP_JOBS) $(MODEL_BUILD)/topup

topup-sweep-ci: $(MODEL_SWEEP)
	bash $(MODEL_DIR)/topup_sweep.sh ci $(MODEL_SWEEP) $(TOPUP_CI_CUBES) $(TOPUP_CI_LONG) \
	  $(TOPUP_JOBS) $(MODEL_BUILD)/topup
