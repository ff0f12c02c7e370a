# kc_qr takes the settings of kc_chol and differs in its netlist and macros
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export DESIGN_NAME = kc_qr
export VERILOG_FILES = $(addprefix $(RTL_DIR)/,$(filter %.sv,$(file <$(RTL_DIR)/kc_qr.f)))

# landing buffer and R store
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

# macros placed by hand (see macro_place_qr.tcl)
export MACRO_PLACEMENT_TCL = $(DESIGN_DIR)/macro_place_qr.tcl
