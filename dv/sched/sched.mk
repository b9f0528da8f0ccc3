# ============================================================================
# sched.mk : power scheduler coverage report and long random run
# ============================================================================

SCHED_ROOT     := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
SCHED_COVERAGE := $(or $(BUILD_DIR),$(SCHED_ROOT)/build)/sched-coverage
SCHED_DATA     := $(or $(BUILD_DIR),$(SCHED_ROOT)/build)/coverage/data
PYTHON         ?= python3

# The CI suite runs two seeds of 40,000 cycles at each size, this run eight
# seeds of 400,000
SCHED_LONG_SEEDS  ?= 1 2 3 4 5 6 7 8
SCHED_LONG_CYCLES ?= 400000

.PHONY: sched-long sched-coverage

sched-long:
	@cd $(SCHED_ROOT) && SEEDS="$(SCHED_LONG_SEEDS)" CYCLES=$(SCHED_LONG_CYCLES) bash dv/sched/run.sh

# Line, branch and cover points of the scheduler's files and the bins of its
# testbench, from the data of the unit-amb_sched suite. With COVERAGE_RUN=0
# it reports on data already in the coverage folder.
sched-coverage:
	@status=0; cd $(SCHED_ROOT); \
	if [ "$(COVERAGE_RUN)" != 0 ]; then \
	  rm -f $(SCHED_DATA)/sched_*.dat; \
	  AMB_COVERAGE_DIR=$(SCHED_DATA) bash scripts/test.sh unit-amb_sched || status=1; \
	fi; \
	ls $(SCHED_DATA)/sched_*.dat > /dev/null \
	  || { echo "FAIL sched-coverage (no data of unit-amb_sched in $(SCHED_DATA))"; exit 1; }; \
	mkdir -p $(SCHED_COVERAGE); \
	cd $(SCHED_COVERAGE) && verilator_coverage --write merged.dat $(SCHED_DATA)/sched_*.dat \
	  && verilator_coverage --filter-type line --write line.dat merged.dat \
	  && verilator_coverage --filter-type branch --write branch.dat merged.dat \
	  && verilator_coverage --write-info rtl.info line.dat branch.dat \
	  || { echo "FAIL sched-coverage (verilator_coverage)"; exit 1; }; \
	cd $(SCHED_ROOT); \
	$(PYTHON) scripts/coverage.py --info $(SCHED_COVERAGE)/rtl.info --dat $(SCHED_COVERAGE)/merged.dat \
	  --filelist rtl/amb_sched.f --exclude dv/sched/coverage_exclusions.txt \
	  --covers dv/sched/cover_unreached.txt --top amb_sched.sv || status=1; \
	if $(PYTHON) dv/scripts/fcov.py --bench sched --unreached dv/sched/fcov_unreached.txt \
	    $(SCHED_DATA)/sched_*.dat; then \
	  echo "PASS sched-fcov"; \
	else \
	  echo "FAIL sched-fcov"; status=1; \
	fi; \
	exit $$status
