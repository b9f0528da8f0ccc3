# ============================================================================
# syn.mk : synthesis, timing and layout targets (outside CI)
# ============================================================================

FLOW_HOME  ?= /opt/orfs/flow
PNR_BUILD  ?= default
PNR_ROWS   := $(ROOT)/syn/builds.txt
PNR_PARAMS ?= $(shell awk -v name=$(PNR_BUILD) '$$1 == name { $$1 = ""; print }' $(PNR_ROWS))
PNR_DIR    := $(BUILD_DIR)/pnr/$(PNR_BUILD)
PNR_REPORT := $(PNR_DIR)/reports/asap7/amb/base

# Rows laid out as a block of their own name its top module here, the rest
# lay out amb_top
PNR_TOP_xmask_full := amb_xmask
PNR_TOP_sched2     := amb_sched
PNR_TOP_sched8     := amb_sched
PNR_TOP_sched32    := amb_sched
PNR_TOP ?= $(or $(PNR_TOP_$(PNR_BUILD)),amb_top)

# amb_xmask alone has 5,241 ports, which need a die perimeter of about 503 um
# at the pin pitch, so its core is placed at a lower utilization
PNR_UTIL_xmask_full := 18
PNR_UTIL ?= $(PNR_UTIL_$(PNR_BUILD))

# The flow reads VERILOG_TOP_PARAMS as a Tcl dict, so NAME=VALUE is split
PNR_MAKE := $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(ROOT)/syn/config.mk \
            AMB_ROOT=$(ROOT) WORK_HOME=$(PNR_DIR) NUM_CORES=$(shell nproc) \
            DESIGN_NAME=$(PNR_TOP) VERILOG_TOP_PARAMS="$(strip $(subst =, ,$(PNR_PARAMS)))" \
            $(if $(PNR_UTIL),CORE_UTILIZATION=$(PNR_UTIL))

.PHONY: pnr-build synth synth-timing pnr pnr-report

# ============================================================================
# Build row check
# ============================================================================

pnr-build:
	@awk -v name=$(PNR_BUILD) '$$1 == name { found = 1 } END { exit !found }' $(PNR_ROWS) || \
	  { echo "PNR_BUILD $(PNR_BUILD) is not a row of syn/builds.txt"; exit 1; }
	@echo "build $(PNR_BUILD): $(PNR_TOP), $(or $(strip $(PNR_PARAMS)),default parameters)"

# ============================================================================
# Flow steps
# ============================================================================

synth: pnr-build
	$(PNR_MAKE) synth

# Slow-corner timing of the synthesized netlist, which fails on a port without
# its own minimum or maximum delay, on a missing or unparsed summary and on
# negative slack
synth-timing: pnr-build
	@test -f $(PNR_DIR)/results/asap7/amb/base/1_synth.odb || \
	  { echo "no netlist in $(PNR_DIR), run make synth first"; exit 1; }
	rm -f $(PNR_REPORT)/synth_timing.rpt $(PNR_REPORT)/synth_timing_units.txt \
	  $(PNR_REPORT)/synth_timing.sdc
	$(PNR_MAKE) run RUN_SCRIPT=$(ROOT)/syn/synth_timing.tcl RUN_LOG_NAME_STEM=1_4_synth_timing
	@cat $(PNR_REPORT)/synth_timing_units.txt
	@awk '$$1 == "worst_slack" && $$2 ~ /^-?[0-9.]+$$/ { slack = $$2; found = 1 } \
	      $$1 == "ports_checked" && $$2 ~ /^[0-9]+$$/ { checked = $$2 } \
	      $$1 == "ports_min_max" && $$2 ~ /^[0-9]+$$/ { complete = $$2 } \
	      /^u_/ && NF == 7 { units++ } \
	      END { if (!found || !units || !checked || complete == "") { print "timing summary missing or unparsed"; exit 1 } \
	            if (complete != checked) { print "ports without a min or max delay"; exit 1 } \
	            if (slack < 0) { print "negative setup slack"; exit 1 } }' \
	  $(PNR_REPORT)/synth_timing_units.txt

pnr: pnr-build
	$(PNR_MAKE)
	$(MAKE) --no-print-directory pnr-report

# Final figures and the release rule, failing on a missing report or value
pnr-report: pnr-build
	$(PNR_MAKE) run RUN_SCRIPT=$(ROOT)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=7_pnr_report
