# synthesis at the slow corner; netlist, reports and figures.txt in the build folder

# dot units of kc_chol, each count in a folder of its own
DOTS ?= 8
SYNTH_DIR ?= $(BUILD)/synth/dots$(DOTS)
QR_SYNTH_DIR ?= $(BUILD)/synth/qr
KEPT_SYNTH_DIR ?= $(BUILD)/synth/dots$(DOTS)_kept

.PHONY: synth-qr synth-kept

# $(call synth_figures,out_dir,block,dot_units[,units])
# The estimate's slack comes from note FLOW-040 in the log, the netlist's from the script.
define synth_figures
mkdir -p $(1)
@rm -f $(1)/figures.txt
@start=$$(date +%s); \
  $(SYN_BIN) tools/synth.tcl $(1) $(2) $(3) $(4) > $(1)/synth.log 2>&1; \
  status=$$?; end=$$(date +%s); \
  if [ $$status -ne 0 ]; then tail -n 30 $(1)/synth.log; exit $$status; fi; \
  grep '^FIGURE' $(1)/synth.log > $(1)/figures.txt; \
  sed -n 's/.*\[FLOW-040\].* met with \([0-9.]*\) ps to spare.*/FIGURE estimate_slack_ps \1/p' \
    $(1)/synth.log >> $(1)/figures.txt; \
  echo "FIGURE run_s $$((end - start))" >> $(1)/figures.txt
@cat $(1)/figures.txt
endef

# $(call synth_run,out_dir,block,dot_units): the figures, and a failure where the clock is missed
define synth_run
$(call synth_figures,$(1),$(2),$(3))
@grep -q '^FIGURE estimate_slack_ps' $(1)/figures.txt || \
  { grep 'FLOW-04[02]' $(1)/synth.log; echo "synth: clock missed by the estimate"; exit 1; }
@awk '$$2 == "wns_ps" && $$3 < 0 { bad = 1 } END { exit bad }' $(1)/figures.txt || \
  { head -n 40 $(1)/paths.rpt; echo "synth: negative setup slack"; exit 1; }
endef

synth:
	$(call synth_run,$(SYNTH_DIR),kc_chol,$(DOTS))

synth-qr:
	$(call synth_run,$(QR_SYNTH_DIR),kc_qr)

# kc_chol with its units and the lanes of kc_dot_array kept, for the equivalence proof alone;
# its slack is reported and not checked, because no layout starts from it
synth-kept:
	$(call synth_figures,$(KEPT_SYNTH_DIR),kc_chol,$(DOTS),units)
