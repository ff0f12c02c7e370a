# place and route of kc_chol on laypnr under the OpenROAD flow scripts, from the netlist of make synth
#
# make pnr DOTS=N builds $(PNR_DIR) = $(BUILD)/pnr/dotsN; the routed netlist is
# $(PNR_DIR)/results/asap7/kc_chol/base/6_final.v (PNR_NETLIST), beside 6_final.gds,
# 6_final.def, 6_final.sdc and 6_final.spef. The figures are in $(PNR_DIR)/figures.txt.

PNR_DIR ?= $(BUILD)/pnr/dots$(DOTS)
PNR_CORES ?= 4
PNR_STAGE ?= finish

PNR_RESULTS = $(PNR_DIR)/results/asap7/kc_chol/base
PNR_REPORTS = $(PNR_DIR)/reports/asap7/kc_chol/base
PNR_LOGS = $(PNR_DIR)/logs/asap7/kc_chol/base
PNR_NETLIST = $(PNR_RESULTS)/6_final.v

# The netlist and constraints are copied in by hand and marked old with -o,
# because the flow would otherwise synthesize the RTL itself. pnr_clocks.tcl aligns the
# virtual port clock with the clock tree from the floorplan on.
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_DIR) \
  OPENROAD_EXE=$$(command -v $(PNR_BIN)) NUM_CORES=$(PNR_CORES) \
  PRE_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_clocks.tcl \
  SYNTH_NETLIST_FILES=$(SYNTH_DIR)/kc_chol.v \
  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

.PHONY: pnr pnr-figures

$(SYNTH_DIR)/kc_chol.v:
	$(MAKE) synth DOTS=$(DOTS)

# every call starts from the netlist; stop early with PNR_STAGE=place, cts or route
pnr: $(SYNTH_DIR)/kc_chol.v
	rm -rf $(PNR_DIR)/results $(PNR_DIR)/logs $(PNR_DIR)/reports $(PNR_DIR)/objects $(PNR_DIR)/figures.txt
	mkdir -p $(PNR_RESULTS)
	cp $(SYNTH_DIR)/kc_chol.v $(PNR_RESULTS)/1_2_yosys.v
	cp syn/kc_block.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	@start=$$(date +%s); \
	  cd $(PNR_DIR) && /usr/bin/time -v -o $(PNR_DIR)/time.txt $(PNR_FLOW) $(PNR_STAGE) > $(PNR_DIR)/flow.log 2>&1; \
	  status=$$?; end=$$(date +%s); \
	  echo "run_s $$((end - start))" > $(PNR_DIR)/run.txt; \
	  if [ $$status -ne 0 ]; then tail -n 30 $(PNR_DIR)/flow.log; echo "pnr: flow stopped, see $(PNR_DIR)/flow.log"; exit $$status; fi
	$(MAKE) --no-print-directory pnr-figures DOTS=$(DOTS)

# figures of the last run; fails on a missing report, negative slack, an unrouted net or a DRC violation
pnr-figures:
	@python3 syn/pnr_figures.py $(PNR_REPORTS) $(PNR_LOGS) --check > $(PNR_DIR)/figures.txt; \
	  status=$$?; \
	  sed -n 's/^run_s \(.*\)/FIGURE run_s \1/p' $(PNR_DIR)/run.txt >> $(PNR_DIR)/figures.txt; \
	  sed -n 's/.*Maximum resident set size (kbytes): \(.*\)/FIGURE peak_memory_kb \1/p' $(PNR_DIR)/time.txt >> $(PNR_DIR)/figures.txt; \
	  cat $(PNR_DIR)/figures.txt; exit $$status
