# Layout unit configuration for OpenROAD-flow-scripts

# The make call names the unit: PNR_TOP is its module and PNR_NETLIST its synthesized netlist
PNR_CONFIG_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM        = asap7
export DESIGN_NAME     = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_CONFIG_DIR)kh_pnr.sdc

# Both corners are timed and repaired; the slow one also sets the flow's voltage and temperature
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros that the RAM wrapper maps in the prediction pipeline and the micro-op cache
PNR_MACROS = fakeram7_256x256 fakeram7_256x32 fakeram7_128x64 fakeram_512x8

export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The macros have no GDS of their own
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION  = 40
export PLACE_DENSITY     = 0.60
export MACRO_PLACE_HALO  = 2 2

# Repair hold to 10 ps past zero. Without a margin, the hold repair of kh_align ended 0.9 ps short
# on an output after extraction.
export HOLD_SLACK_MARGIN = 10

# Take the reset exception back once the clock tree is built, and report every unit alike
export POST_CTS_TCL          = $(PNR_CONFIG_DIR)reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)unit_report.tcl
