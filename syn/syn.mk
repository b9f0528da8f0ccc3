# ============================================================================
# syn.mk : synthesis and layout targets (outside CI)
# ============================================================================

FLOW_HOME ?= /opt/orfs/flow
PNR_BUILD ?= default
PNR_PARAMS ?=
PNR_DIR   := $(BUILD_DIR)/pnr/$(PNR_BUILD)
PNR_MAKE  := $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(ROOT)/syn/config.mk \
             AMB_ROOT=$(ROOT) WORK_HOME=$(PNR_DIR) NUM_CORES=$(shell nproc) \
             VERILOG_TOP_PARAMS="$(PNR_PARAMS)"

.PHONY: synth pnr

synth:
	$(PNR_MAKE) synth

pnr:
	$(PNR_MAKE)
