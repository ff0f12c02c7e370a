# place and route on laypnr under the OpenROAD flow scripts, from the netlist of make synth or make synth-qr
#
# make pnr DOTS=N builds kc_chol in $(PNR_DIR) = $(BUILD)/pnr/dotsN, and make pnr-qr builds kc_qr
# in $(PNR_QR_DIR) = $(BUILD)/pnr/qr. The routed netlists are PNR_NETLIST and PNR_QR_NETLIST
# (results/asap7/BLOCK/base/6_final.v), beside 6_final.gds, 6_final.def, 6_final.sdc and
# 6_final.spef. The figures of each run are in figures.txt of its folder.

PNR_DIR ?= $(BUILD)/pnr/dots$(DOTS)
PNR_QR_DIR ?= $(BUILD)/pnr/qr
PNR_CORES ?= 4
PNR_STAGE ?= finish

# $(call pnr_base,dir,block,kind) for kind results, reports or logs
pnr_base = $(1)/$(3)/asap7/$(2)/base

PNR_RESULTS = $(call pnr_base,$(PNR_DIR),kc_chol,results)
PNR_NETLIST = $(PNR_RESULTS)/6_final.v
PNR_QR_NETLIST = $(call pnr_base,$(PNR_QR_DIR),kc_qr,results)/6_final.v

# $(call pnr_flow,dir,block,config,netlist)
# The netlist and constraints are copied in by hand and marked old with -o,
# because the flow would otherwise synthesize the RTL itself. pnr_clocks.tcl aligns the
# virtual port clock with the clock tree from the floorplan on, and pnr_routed_repair.tcl
# repairs limits and timing on the extracted wires after detailed route, which the flow
# does not do.
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/$(3) WORK_HOME=$(1) \
  OPENROAD_EXE=$$(command -v $(PNR_BIN)) NUM_CORES=$(PNR_CORES) \
  PRE_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_clocks.tcl \
  POST_DETAIL_ROUTE_TCL=$(CURDIR)/tools/pnr_routed_repair.tcl \
  SYNTH_NETLIST_FILES=$(4) \
  -o $(call pnr_base,$(1),$(2),results)/1_2_yosys.v -o $(call pnr_base,$(1),$(2),results)/1_2_yosys.sdc

# $(call pnr_run,dir,block,config,netlist)
# every call starts from the netlist; stop early with PNR_STAGE=place, cts or route
define pnr_run
rm -rf $(1)/results $(1)/logs $(1)/reports $(1)/objects $(1)/figures.txt
mkdir -p $(call pnr_base,$(1),$(2),results)
cp $(4) $(call pnr_base,$(1),$(2),results)/1_2_yosys.v
cp syn/kc_block.sdc $(call pnr_base,$(1),$(2),results)/1_2_yosys.sdc
@start=$$(date +%s); \
  cd $(1) && /usr/bin/time -v -o $(1)/time.txt $(call pnr_flow,$(1),$(2),$(3),$(4)) $(PNR_STAGE) > $(1)/flow.log 2>&1; \
  status=$$?; end=$$(date +%s); \
  echo "run_s $$((end - start))" > $(1)/run.txt; \
  if [ $$status -ne 0 ]; then tail -n 30 $(1)/flow.log; echo "pnr: flow stopped, see $(1)/flow.log"; exit $$status; fi
$(call pnr_figures,$(1),$(2))
endef

# $(call pnr_figures,dir,block)
# figures of the last run; fails on a missing report, negative slack, an unrouted net or a DRC violation
define pnr_figures
@python3 syn/pnr_figures.py $(call pnr_base,$(1),$(2),reports) $(call pnr_base,$(1),$(2),logs) --check > $(1)/figures.txt; \
  status=$$?; \
  sed -n 's/^run_s \(.*\)/FIGURE run_s \1/p' $(1)/run.txt >> $(1)/figures.txt; \
  sed -n 's/.*Maximum resident set size (kbytes): \(.*\)/FIGURE peak_memory_kb \1/p' $(1)/time.txt >> $(1)/figures.txt; \
  cat $(1)/figures.txt; exit $$status
endef

.PHONY: pnr pnr-figures pnr-qr pnr-figures-qr

$(SYNTH_DIR)/kc_chol.v:
	$(MAKE) synth DOTS=$(DOTS)

$(QR_SYNTH_DIR)/kc_qr.v:
	$(MAKE) synth-qr

pnr: $(SYNTH_DIR)/kc_chol.v
	$(call pnr_run,$(abspath $(PNR_DIR)),kc_chol,syn/config.mk,$(SYNTH_DIR)/kc_chol.v)

pnr-figures:
	$(call pnr_figures,$(abspath $(PNR_DIR)),kc_chol)

pnr-qr: $(QR_SYNTH_DIR)/kc_qr.v
	$(call pnr_run,$(abspath $(PNR_QR_DIR)),kc_qr,syn/config_qr.mk,$(QR_SYNTH_DIR)/kc_qr.v)

pnr-figures-qr:
	$(call pnr_figures,$(abspath $(PNR_QR_DIR)),kc_qr)
