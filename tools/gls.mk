# gate-level simulation of a netlist in four states from unknown values, cell models without timing

# the routed netlist of the release layout by default; GLS_DOTS=8 GLS_NETLIST=$(BUILD)/synth/dots8/kc_chol.v
# runs the synthesized full block
GLS_DOTS ?= 4
GLS_NETLIST ?= $(BUILD)/pnr/dots$(GLS_DOTS)/results/asap7/kc_chol/base/6_final.v
GLS_DIR ?= $(BUILD)/gls
GLS_SIM_ARGS ?=
GLS_ENV ?= KC_DOT_UNITS=$(GLS_DOTS)
GLS_DV ?= $(CURDIR)/dv
GLS_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_SEQ := $(GLS_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v

# The plain flip-flops are taken from the platform's dff.v rather than the table models,
# because the tables made the simulation some nine times slower. Both give x for an
# unknown D, and the clock is never unknown here.
GLS_CELLS := $(filter-out $(GLS_SEQ),$(sort $(wildcard $(GLS_CELL_DIR)/*_RVT_*.v))) \
  $(GLS_DIR)/cells/seq_rvt.v $(GLS_CELL_DIR)/dff.v $(GLS_CELL_DIR)/empty.v
GLS_BENCH := $(CURDIR)/dv/gls/fakeram7_64x256.sv $(CURDIR)/dv/tb/kc_chol_tb.sv
GLS_MODULES ?= test_kc_gls,test_kc_chol,test_kc_clients

# about 16,000 cycles; GLS_TESTS='test_kc_gls\.' runs a shorter set of about 2,600
GLS_TESTS ?= test_kc_gls\.test_reset_known$$|test_kc_chol\.test_every_order$$|test_kc_chol\.test_failures$$|test_kc_clients\.test_read_error$$

.PHONY: gls gls-rtl

gls: SIM_ARGS = -nospecify -D KC_NETLIST $(GLS_SIM_ARGS)
gls: EXTRA_ENV = COCOTB_TEST_FILTER='$(GLS_TESTS)' $(GLS_ENV)
gls: venv
	@test -s $(GLS_NETLIST) || { echo "gls: no netlist $(GLS_NETLIST)"; exit 1; }
	@for model in $(GLS_SEQ) $(filter $(GLS_CELL_DIR)/%,$(GLS_CELLS)); do \
	  test -s $$model || { echo "gls: no cell models $$model"; exit 1; }; done
	mkdir -p $(GLS_DIR)/cells
	awk '/^module DFFHQNx[123]_ASAP7_75t_R/ { skip = 1 } !skip { print } skip && /^endmodule/ { skip = 0 }' \
	  $(GLS_SEQ) > $(GLS_DIR)/cells/seq_rvt.v
	printf '%s\n' $(GLS_CELLS) $(abspath $(GLS_NETLIST)) $(GLS_BENCH) > $(GLS_DIR)/gls.f
	@start=$$(date +%s); \
	  ( $(call sim_cocotb,$(GLS_DIR),$(GLS_DIR)/gls.f,kc_chol_tb,$(GLS_MODULES),$(CURDIR)/dv/gls:$(GLS_DV)/tests:$(GLS_DV)/model) ); \
	  status=$$?; echo "gls: simulator exit $$status after $$(( $$(date +%s) - start )) s"; exit $$status
	$(VENV_PY) dv/gls/sim_rate.py $(GLS_DIR)/results.xml
	$(VENV_PY) dv/check_results.py $(GLS_DIR)/results.xml

# the same tests on the RTL, for their cycle counts and as a check of the tests themselves
gls-rtl: EXTRA_ENV = COCOTB_TEST_FILTER='$(GLS_TESTS)'
gls-rtl: venv
	$(call sim_cocotb,$(BUILD)/gls_rtl,$(TB_F),kc_chol_tb,$(GLS_MODULES),$(CURDIR)/dv/gls:$(CURDIR)/dv/tests:$(CURDIR)/dv/model)
	$(VENV_PY) dv/gls/sim_rate.py $(BUILD)/gls_rtl/results.xml
	$(VENV_PY) dv/check_results.py $(BUILD)/gls_rtl/results.xml
