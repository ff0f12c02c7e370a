# equivalence of a netlist with the RTL, unit by unit where the netlist keeps the units as modules

EQ_UNITS_DIR ?= $(BUILD)/synth_units
EQ_NETLIST ?= $(EQ_UNITS_DIR)/kc_chol.v
EQ_STAGES ?=
EQ_DIR ?= $(BUILD)/eq
EQ_BUDGET_S ?= 1800
EQ_THREADS ?= 4
EQ_RSS_GB ?= 8
EQ_PARAMS ?=
EQ_ARGS ?=
EQ_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
EQ_CELL_LIBS := $(addprefix $(EQ_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
EQ_LIBS := $(EQ_CELL_LIBS) $(EQ_LIB_DIR)/fakeram7_64x256.lib
EQ_QR_LIBS := $(EQ_CELL_LIBS) $(EQ_LIB_DIR)/fakeram7_256x256.lib $(EQ_LIB_DIR)/fakeregfile_128x64.lib

.PHONY: equiv synth-units equiv-qr equiv-kept

EQ_UNITS := kc_chol kc_rst_sync kc_regs kc_sched kc_dma kc_slot_store kc_seq kc_dot_array kc_dot_unit kc_rsqrt
EQ_RTL := $(shell sed -n 's|^\([a-z].*\.sv\)$$|rtl/\1|p' rtl/kc_chol.f) rtl/kc_assert.svh

# the block built unit by unit, which the proof needs and the release netlist does not
synth-units: $(EQ_UNITS_DIR)/kc_chol.v

$(EQ_UNITS_DIR)/%/netlist.v: $(EQ_RTL) tools/synth_units.tcl tools/synth_setup.tcl syn/kc_block.sdc
	mkdir -p $(@D)
	$(SYN_BIN) tools/synth_units.tcl $(@D) $* > $(@D)/synth.log 2>&1 || { tail -n 30 $(@D)/synth.log; exit 1; }
	@echo "$* $$(grep '^FIGURE cells' $(@D)/synth.log)"

$(EQ_UNITS_DIR)/kc_chol.v: $(EQ_UNITS:%=$(EQ_UNITS_DIR)/%/netlist.v) tools/join_units.py
	python3 tools/join_units.py $@ $(EQ_UNITS:%=$(EQ_UNITS_DIR)/%/netlist.v)

# $(call eq_units_run,netlist,out_dir,file_list,top,libs,stage_args,params,args)
define eq_units_run
@test -s $(1) || { echo "equiv: no netlist $(1)"; exit 1; }
python3 tools/eq_units.py --netlist $(1) --out $(2) --file-list $(3) --top $(4) \
  --include $(dir $(3)) --define KC_RAM_MACROS --clock clk_i --budget $(EQ_BUDGET_S) --threads $(EQ_THREADS) --rss-gb $(EQ_RSS_GB) \
  $(6) --reset rst_ni=0 $(addprefix --param ,$(7)) $(addprefix --lib ,$(5)) $(8)
endef

equiv: $(if $(filter $(EQ_UNITS_DIR)/kc_chol.v,$(EQ_NETLIST)),synth-units)
	$(call eq_units_run,$(EQ_NETLIST),$(EQ_DIR),$(RTL_F),kc_chol,$(EQ_LIBS),--unit-stages $(EQ_UNITS_DIR) $(if $(EQ_STAGES),--stages $(EQ_STAGES)),$(EQ_PARAMS),$(EQ_ARGS))

# every module of the netlist of make synth-qr, which keeps the units, each variant against its RTL module
EQ_QR_NETLIST ?= $(QR_SYNTH_DIR)/kc_qr.v
EQ_QR_DIR ?= $(BUILD)/eq_qr
EQ_QR_UNITS_DIR ?= $(BUILD)/synth_units_qr
EQ_QR_RTL := $(shell sed -n 's|^\([a-z].*\.sv\)$$|rtl/\1|p' rtl/kc_qr.f) rtl/kc_assert.svh

# The stages of synth-qr are too large to guide the proof of a module. kc_qr_back_step stayed
# undecided without hints, so it is also built alone for the stages of that build.
EQ_QR_HINTED := kc_qr_back_step

$(EQ_QR_HINTED:%=$(EQ_QR_UNITS_DIR)/%/netlist.v): $(EQ_QR_UNITS_DIR)/%/netlist.v: $(EQ_QR_RTL) tools/synth_units.tcl tools/synth_setup.tcl
	mkdir -p $(@D)
	$(SYN_BIN) tools/synth_units.tcl $(@D) $* kc_qr > $(@D)/synth.log 2>&1 || { tail -n 30 $(@D)/synth.log; exit 1; }
	@echo "$* $$(grep '^FIGURE cells' $(@D)/synth.log)"

equiv-qr: $(EQ_QR_HINTED:%=$(EQ_QR_UNITS_DIR)/%/netlist.v)
	$(call eq_units_run,$(EQ_QR_NETLIST),$(EQ_QR_DIR),$(QR_F),kc_qr,$(EQ_QR_LIBS),--unit-stages $(EQ_QR_UNITS_DIR) --stages $(or $(EQ_STAGES),$(dir $(EQ_QR_NETLIST))stages),,$(EQ_ARGS))

# the modules of kc_dot_array in the netlist of make synth-kept, its lanes taken as boxes
EQ_KEPT_UNITS ?= kc_dot_array kc_dot_unit kc_scale_lane kc_dot_resbuf
EQ_KEPT_DIR ?= $(BUILD)/eq_kept_dots$(DOTS)

equiv-kept:
	$(call eq_units_run,$(KEPT_SYNTH_DIR)/kc_chol.v,$(EQ_KEPT_DIR),$(RTL_F),kc_chol,$(EQ_LIBS),--stages $(or $(EQ_STAGES),$(KEPT_SYNTH_DIR)/stages),NumDotUnits=$(DOTS),--units "$(EQ_KEPT_UNITS)" $(EQ_ARGS))

# the routed netlist against the netlist the layout started from, register by register
EQ_LAYOUT_GOLDEN ?=
EQ_LAYOUT_DIR ?= $(BUILD)/eq_layout
EQ_QR_LAYOUT_RESULTS ?= $(BUILD)/pnr/qr/results/asap7/kc_qr/base
EQ_QR_LAYOUT_DIR ?= $(BUILD)/eq_layout_qr

.PHONY: equiv-layout equiv-layout-qr

# $(call eq_layout_run,golden,routed,out_dir,top,libs)
define eq_layout_run
@test -s "$(1)" -a -s "$(2)" || { echo "equiv-layout: no netlist $(1) or $(2)"; exit 1; }
rm -rf $(3) && mkdir -p $(3)/in
cp $(1) $(3)/in/synthesized.v
cp $(2) $(3)/in/routed.v
@cd $$(realpath $(3)) && start=$$(date +%s); \
  $(EQ_BIN) in/synthesized.v in/routed.v --top $(4) --paired --clock clk_i --wall $(EQ_BUDGET_S) \
    --mem $(EQ_RSS_GB) --threads $(EQ_THREADS) $(addprefix --lib ,$(5)) --report report.json > eqcheck.out 2>&1; \
  status=$$?; grep -v '^generated-by' eqcheck.out | head -n 8; \
  echo "eq: layout $$(grep -cE '^ +([A-Za-z0-9_]+_ASAP7_75t_R|fakeram[0-9a-z_]+|fakeregfile[0-9a-z_]+) ' in/routed.v) cells  $$([ $$status -eq 0 ] && echo PASS || echo "FAIL exit $$status")  $$(( $$(date +%s) - start )) s"; \
  exit $$status
endef

equiv-layout:
	$(call eq_layout_run,$(EQ_LAYOUT_GOLDEN),$(EQ_NETLIST),$(EQ_LAYOUT_DIR),kc_chol,$(EQ_LIBS))

# the layout of kc_qr, from 1_2_yosys.v to 6_final.v of its results; it fails unless the layout
# started from the netlist whose modules make equiv-qr proves
equiv-layout-qr:
	@cmp -s $(EQ_QR_LAYOUT_RESULTS)/1_2_yosys.v $(EQ_QR_NETLIST) \
	  && echo "eq: the layout started from $(EQ_QR_NETLIST)" \
	  || { echo "eq: the layout did not start from $(EQ_QR_NETLIST), whose modules make equiv-qr proves"; exit 1; }
	$(call eq_layout_run,$(EQ_QR_LAYOUT_RESULTS)/1_2_yosys.v,$(EQ_QR_LAYOUT_RESULTS)/6_final.v,$(EQ_QR_LAYOUT_DIR),kc_qr,$(EQ_QR_LIBS))
