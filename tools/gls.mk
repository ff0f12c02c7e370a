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
# unknown D, and the clock is never unknown here. The trimmed table file is written into
# each run's own folder.
GLS_TABLE_CELLS := $(filter-out $(GLS_SEQ),$(sort $(wildcard $(GLS_CELL_DIR)/*_RVT_*.v)))
GLS_PLAIN_CELLS := $(GLS_CELL_DIR)/dff.v $(GLS_CELL_DIR)/empty.v
GLS_BENCH := $(CURDIR)/dv/gls/kc_gls_ram_sp.sv $(CURDIR)/dv/gls/fakeram7_64x256.sv $(CURDIR)/dv/tb/kc_chol_tb.sv
GLS_MODULES ?= test_kc_gls,test_kc_chol,test_kc_clients

# about 16,000 cycles; GLS_TESTS='test_kc_gls\.' runs a shorter set of about 2,600
GLS_TESTS ?= test_kc_gls\.test_reset_known$$|test_kc_chol\.test_every_order$$|test_kc_chol\.test_failures$$|test_kc_clients\.test_read_error$$

# kc_qr, by default from the routed netlist of its layout
GLS_QR_NETLIST ?= $(BUILD)/pnr/qr/results/asap7/kc_qr/base/6_final.v
GLS_QR_DIR ?= $(BUILD)/gls_qr
GLS_QR_BENCH := $(CURDIR)/dv/gls/kc_gls_ram_sp.sv $(CURDIR)/dv/gls/fakeram7_256x256.sv $(CURDIR)/dv/gls/fakeregfile_128x64.sv \
  $(CURDIR)/dv/tb/kc_qr_tb.sv
GLS_QR_MODULES ?= test_kc_qr_gls
GLS_QR_TESTS ?= test_kc_qr_gls\.

# one gate-level run: $(call gls_run,run_dir,netlist,bench_files,top,test_modules,dv_dir)
define gls_run
@test -s $(2) || { echo "gls: no netlist $(2)"; exit 1; }
@for model in $(GLS_SEQ) $(GLS_TABLE_CELLS) $(GLS_PLAIN_CELLS); do \
  test -s $$model || { echo "gls: no cell models $$model"; exit 1; }; done
mkdir -p $(1)/cells
awk '/^module DFFHQNx[123]_ASAP7_75t_R/ { skip = 1 } !skip { print } skip && /^endmodule/ { skip = 0 }' \
  $(GLS_SEQ) > $(1)/cells/seq_rvt.v
printf '%s\n' $(GLS_TABLE_CELLS) $(1)/cells/seq_rvt.v $(GLS_PLAIN_CELLS) $(abspath $(2)) $(3) > $(1)/gls.f
@start=$$(date +%s); \
  ( $(call sim_cocotb,$(1),$(1)/gls.f,$(4),$(5),$(CURDIR)/dv/gls:$(6)/tests:$(6)/model) ); \
  status=$$?; echo "gls: simulator exit $$status after $$(( $$(date +%s) - start )) s"; exit $$status
$(VENV_PY) dv/gls/sim_rate.py $(1)/results.xml
$(VENV_PY) dv/check_results.py $(1)/results.xml
endef

# the same tests on the RTL, for their cycle counts and as a check of the tests themselves:
# $(call gls_rtl_run,run_dir,file_list,top,test_modules)
define gls_rtl_run
$(call sim_cocotb,$(1),$(2),$(3),$(4),$(CURDIR)/dv/gls:$(CURDIR)/dv/tests:$(CURDIR)/dv/model)
$(VENV_PY) dv/gls/sim_rate.py $(1)/results.xml
$(VENV_PY) dv/check_results.py $(1)/results.xml
endef

.PHONY: gls gls-rtl gls-qr gls-qr-rtl

gls: SIM_ARGS = -nospecify -D KC_NETLIST $(GLS_SIM_ARGS)
gls: EXTRA_ENV = COCOTB_TEST_FILTER='$(GLS_TESTS)' $(GLS_ENV)
gls: venv
	$(call gls_run,$(GLS_DIR),$(GLS_NETLIST),$(GLS_BENCH),kc_chol_tb,$(GLS_MODULES),$(GLS_DV))

gls-rtl: EXTRA_ENV = COCOTB_TEST_FILTER='$(GLS_TESTS)'
gls-rtl: venv
	$(call gls_rtl_run,$(BUILD)/gls_rtl,$(TB_F),kc_chol_tb,$(GLS_MODULES))

gls-qr: SIM_ARGS = -nospecify -D KC_NETLIST $(GLS_SIM_ARGS)
gls-qr: EXTRA_ENV = COCOTB_TEST_FILTER='$(GLS_QR_TESTS)'
gls-qr: venv
	$(call gls_run,$(GLS_QR_DIR),$(GLS_QR_NETLIST),$(GLS_QR_BENCH),kc_qr_tb,$(GLS_QR_MODULES),$(GLS_DV))

gls-qr-rtl: EXTRA_ENV = COCOTB_TEST_FILTER='$(GLS_QR_TESTS)'
gls-qr-rtl: venv
	$(call gls_rtl_run,$(BUILD)/gls_qr_rtl,$(QR_TB_F),kc_qr_tb,$(GLS_QR_MODULES))
