# synthesis of kc_chol at the slow corner; netlist and reports in $(SYNTH_DIR)

# dot units of the top, each count in a folder of its own
DOTS ?= 8
SYNTH_DIR ?= $(BUILD)/synth/dots$(DOTS)

# the estimate's slack comes from note FLOW-040 in the log, the netlist's from the script
synth:
	mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/figures.txt
	@start=$$(date +%s); \
	  $(SYN_BIN) tools/synth.tcl $(SYNTH_DIR) $(DOTS) > $(SYNTH_DIR)/synth.log 2>&1; \
	  status=$$?; end=$$(date +%s); \
	  if [ $$status -ne 0 ]; then tail -n 30 $(SYNTH_DIR)/synth.log; exit $$status; fi; \
	  grep '^FIGURE' $(SYNTH_DIR)/synth.log > $(SYNTH_DIR)/figures.txt; \
	  sed -n 's/.*\[FLOW-040\].* met with \([0-9.]*\) ps to spare.*/FIGURE estimate_slack_ps \1/p' \
	    $(SYNTH_DIR)/synth.log >> $(SYNTH_DIR)/figures.txt; \
	  echo "FIGURE run_s $$((end - start))" >> $(SYNTH_DIR)/figures.txt
	@cat $(SYNTH_DIR)/figures.txt
	@grep -q '^FIGURE estimate_slack_ps' $(SYNTH_DIR)/figures.txt || \
	  { grep 'FLOW-04[02]' $(SYNTH_DIR)/synth.log; echo "synth: clock missed by the estimate"; exit 1; }
	@awk '$$2 == "wns_ps" && $$3 < 0 { bad = 1 } END { exit bad }' $(SYNTH_DIR)/figures.txt || \
	  { head -n 40 $(SYNTH_DIR)/paths.rpt; echo "synth: negative setup slack"; exit 1; }
