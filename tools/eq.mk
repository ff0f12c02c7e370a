# equivalence of a netlist with the RTL, unit by unit where the netlist keeps the units as modules

EQ_UNITS_DIR ?= $(BUILD)/synth_units
EQ_NETLIST ?= $(EQ_UNITS_DIR)/kc_chol.v
EQ_STAGES ?=
EQ_DIR ?= $(BUILD)/eq
EQ_BUDGET_S ?= 1800
EQ_THREADS ?= 4
EQ_RSS_GB ?= 10
EQ_PARAMS ?=
EQ_ARGS ?=
EQ_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
EQ_LIBS := $(addprefix $(EQ_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz) \
  $(EQ_LIB_DIR)/fakeram7_64x256.lib

.PHONY: equiv synth-units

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

equiv: $(if $(filter $(EQ_UNITS_DIR)/kc_chol.v,$(EQ_NETLIST)),synth-units)
	@test -s $(EQ_NETLIST) || { echo "equiv: no netlist $(EQ_NETLIST)"; exit 1; }
	python3 tools/eq_units.py --netlist $(EQ_NETLIST) --out $(EQ_DIR) --file-list $(RTL_F) \
	  --include $(dir $(RTL_F)) --define KC_RAM_MACROS --clock clk_i --budget $(EQ_BUDGET_S) --threads $(EQ_THREADS) --rss-gb $(EQ_RSS_GB) \
	  --unit-stages $(EQ_UNITS_DIR) $(if $(EQ_STAGES),--stages $(EQ_STAGES)) --reset rst_ni=0 \
	  $(addprefix --param ,$(EQ_PARAMS)) \
	  $(addprefix --lib ,$(EQ_LIBS)) $(EQ_ARGS)

# the routed netlist against the netlist the layout started from, register by register
EQ_LAYOUT_GOLDEN ?=
EQ_LAYOUT_DIR ?= $(BUILD)/eq_layout

.PHONY: equiv-layout

equiv-layout:
	@test -s "$(EQ_LAYOUT_GOLDEN)" -a -s "$(EQ_NETLIST)" || { echo "equiv-layout: set EQ_LAYOUT_GOLDEN and EQ_NETLIST"; exit 1; }
	rm -rf $(EQ_LAYOUT_DIR) && mkdir -p $(EQ_LAYOUT_DIR)/in
	cp $(EQ_LAYOUT_GOLDEN) $(EQ_LAYOUT_DIR)/in/synthesized.v
	cp $(EQ_NETLIST) $(EQ_LAYOUT_DIR)/in/routed.v
	@cd $$(realpath $(EQ_LAYOUT_DIR)) && start=$$(date +%s); \
	  $(EQ_BIN) in/synthesized.v in/routed.v --top kc_chol --paired --clock clk_i --wall $(EQ_BUDGET_S) \
	    --mem $(EQ_RSS_GB) --threads $(EQ_THREADS) $(addprefix --lib ,$(EQ_LIBS)) --report report.json > eqcheck.out 2>&1; \
	  status=$$?; grep -v '^generated-by' eqcheck.out | head -n 8; \
	  echo "eq: layout $$(grep -cE '^ +([A-Za-z0-9_]+_ASAP7_75t_R|fakeram[0-9a-z_]+) ' in/routed.v) cells  $$([ $$status -eq 0 ] && echo PASS || echo "FAIL exit $$status")  $$(( $$(date +%s) - start )) s"; \
	  exit $$status
