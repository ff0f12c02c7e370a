export DESIGN_NAME = kc_chol
export PLATFORM = asap7

export RTL_DIR = $(DESIGN_DIR)/../rtl
export VERILOG_FILES = $(addprefix $(RTL_DIR)/,$(filter %.sv,$(file <$(RTL_DIR)/kc_chol.f)))
export VERILOG_INCLUDE_DIRS = $(RTL_DIR)
export VERILOG_DEFINES = -D KC_RAM_MACROS
export SYNTH_HDL_FRONTEND = slang
export SDC_FILE = $(DESIGN_DIR)/kc_block.sdc

# slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# landing buffer macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY ?= 0.60

# timing repair
# Hold is repaired to 20 ps above zero at the fast corner, because the
# extracted wires after detailed route shift early paths by a few ps.
export HOLD_SLACK_MARGIN ?= 20
export SETUP_SLACK_MARGIN ?= 0
export TNS_END_PERCENT = 100

# reset pins are timed from the clock tree on, figures for both corners at the end
export PRE_CTS_TCL = $(DESIGN_DIR)/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/corner_report.tcl
