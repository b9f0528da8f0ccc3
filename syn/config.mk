# ============================================================================
# config.mk : OpenROAD flow configuration of amb_top on ASAP7
# ============================================================================

export DESIGN_NAME      = amb_top
export DESIGN_NICKNAME ?= amb
export PLATFORM         = asap7

# The power scheduler is a block of its own with its own file list and SDC
AMB_FILE_LIST = $(if $(filter amb_sched,$(DESIGN_NAME)),amb_sched.f,amb.f)
AMB_SDC       = $(if $(filter amb_sched,$(DESIGN_NAME)),sched_constraints.sdc,constraints.sdc)

export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export VERILOG_FILES        = $(shell sed -n 's|^\([a-z_].*\.sv\)$$|$(AMB_ROOT)/rtl/\1|p' $(AMB_ROOT)/rtl/$(AMB_FILE_LIST))
export VERILOG_INCLUDE_DIRS = $(AMB_ROOT)/rtl

export VERILOG_TOP_PARAMS  ?=
export SDC_FILE             = $(AMB_ROOT)/syn/$(AMB_SDC)

# Store macros
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeram7_256x34.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x34.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
export ADDER_MAP_FILE  :=

# Slow and fast corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55

# The 1687 client inputs sit side by side on one edge, so that the skew that
# syn/constraints.sdc bounds stays small
export IO_CONSTRAINTS   = $(AMB_ROOT)/syn/io_constraints.tcl

# Hold is repaired to 35 ps above zero at CTS and global route, because
# detailed routing took up to 28 ps of hold slack at the fast corner from
# flip-flop to store-macro input pins that global-route parasitics showed as
# met, so a margin of 25 ps left 2.9 ps unmet. A margin of 50 ps needed more
# hold buffers than the resizer's limit of 20% of the instances.
export HOLD_SLACK_MARGIN = 35
