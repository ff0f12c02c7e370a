PYTHON ?= python3
BUILD ?= $(CURDIR)/build
VENV := $(BUILD)/venv
VENV_PY := $(VENV)/bin/python
RTL_F := $(CURDIR)/rtl/kc_chol.f
TB_F := $(CURDIR)/dv/tb/kc_chol_tb.f
TOP := kc_chol
QR_F := $(CURDIR)/rtl/kc_qr.f
QR_TOP := kc_qr

.DEFAULT_GOAL := all

include tools/tools.mk
-include tools/synth.mk
-include tools/pnr.mk
-include tools/eq.mk
-include tools/gls.mk
-include dv/coverage/coverage.mk
-include dv/formal/formal.mk
-include dv/mutants/mutants.mk
-include dv/tests/soak.mk
-include dv/tests/qr.mk
-include dv/tests/qr_traffic.mk
-include dv/tests/qr_targets.mk

.PHONY: all ci lint test elab venv synth coverage formal mutants clean \
	test-rsqrt test-dot test-arb test-top test-random-init test-clients test-solve test-mutants perf-batch accuracy fairness latency \
	test-qr-units test-qr-gen test-qr-dma test-qr-rstore test-qr-back test-qr-sched test-qr-seq test-qr-rot

all: lint test elab

# what every landing runs: static checks, then the tests four at a time, then coverage, proofs and mutants
ci:
	@$(tools_check)
	$(MAKE) lint elab venv
	$(MAKE) -j4 test
	$(MAKE) coverage formal mutants

venv: $(VENV)/.done

$(VENV)/.done: dv/requirements.txt
	$(PYTHON) -m venv $(VENV)
	$(VENV_PY) -m pip install --quiet --disable-pip-version-check -r dv/requirements.txt
	touch $@

# lint, and every rtl file as the formatter writes it
lint:
	verilator --lint-only -Wall -Irtl rtl/kc_lint.vlt -F $(RTL_F) --top-module $(TOP)
	slang -q -Irtl -F $(RTL_F) --top $(TOP)
	@for count in 4 2 1; do \
	  echo "lint with $$count dot units"; \
	  verilator --lint-only -Wall -Irtl rtl/kc_lint.vlt -F $(RTL_F) --top-module $(TOP) -GNumDotUnits=$$count || exit 1; \
	  slang -q -Irtl -F $(RTL_F) --top $(TOP) -G NumDotUnits=$$count || exit 1; \
	done
	verilator --lint-only -Wall -Irtl rtl/kc_lint.vlt -F $(QR_F) --top-module $(QR_TOP)
	slang -q -Irtl -F $(QR_F) --top $(QR_TOP)
	@command -v verible-verilog-format > /dev/null || { echo "missing tool: verible-verilog-format"; exit 1; }
	@status=0; for file in rtl/*.sv rtl/*.svh; do \
	  verible-verilog-format --verify $$file || { echo "not formatted: $$file"; status=1; }; \
	done; exit $$status

# structural checks
elab:
	$(call elab_check,$(RTL_F),$(TOP))
	$(call elab_check,$(QR_F),$(QR_TOP))

# unit tests, top-level tests and the measured targets
test: test-rsqrt test-dot test-arb test-top test-random-init test-clients test-solve test-mutants perf-batch accuracy fairness latency soak-ci soak-qr-ci \
	test-qr-units test-qr test-qr-clients qr-perf-batch qr-latency qr-fairness qr-accuracy qr-share

test-rsqrt:
	$(call sim_sv,$(BUILD)/rsqrt,$(CURDIR)/dv/unit/rsqrt/tb_kc_rsqrt.f,tb_kc_rsqrt,1)

test-dot: venv
	$(call sim_cocotb,$(BUILD)/dot,$(CURDIR)/dv/unit/dot/tb_kc_dot_array.f,kc_dot_array,test_kc_dot_array,$(CURDIR)/dv/unit/dot:$(CURDIR)/dv/model)
	$(VENV_PY) dv/check_results.py $(BUILD)/dot/results.xml

test-arb: venv
	$(call sim_cocotb,$(BUILD)/arb,$(CURDIR)/dv/unit/arb/tb_kc_seq_arb.f,tb_kc_seq_arb,test_kc_seq_arb,$(CURDIR)/dv/unit/arb)
	$(VENV_PY) dv/check_results.py $(BUILD)/arb/results.xml
	$(call sim_cocotb,$(BUILD)/arb_qr,$(CURDIR)/dv/unit/arb/tb_kc_qr_seq_arb.f,tb_kc_qr_seq_arb,test_kc_qr_seq_arb,$(CURDIR)/dv/unit/arb)
	$(VENV_PY) dv/check_results.py $(BUILD)/arb_qr/results.xml

# unit testbenches of the qr engine
test-qr-units: test-qr-gen test-qr-rot test-qr-dma test-qr-rstore test-qr-back test-qr-sched test-qr-seq

test-qr-gen test-qr-rot test-qr-dma test-qr-rstore test-qr-back test-qr-sched test-qr-seq: test-qr-%:
	$(call sim_sv,$(BUILD)/qr_$*,$(CURDIR)/dv/unit/$*/tb_kc_qr_$*.f,tb_kc_qr_$*,1)

# top-level cocotb module $(1) in build folder $(2)
define run_top
$(call sim_cocotb,$(BUILD)/$(2),$(TB_F),kc_chol_tb,$(1),$(CURDIR)/dv/tests:$(CURDIR)/dv/model)
$(VENV_PY) dv/check_results.py $(BUILD)/$(2)/results.xml
endef

test-top: venv
	$(call run_top,test_kc_chol,top)

test-random-init: SIM_ARGS = $(RANDOM_INIT_ARGS)
test-random-init: venv
	$(call run_top,test_kc_chol,top_random)

test-clients: venv
	$(call run_top,test_kc_clients,clients)

perf-batch: venv
	$(call run_top,test_kc_perf,perf)

accuracy: venv
	$(call run_top,test_kc_accuracy,accuracy)

fairness: venv
	$(call run_top,test_kc_fairness,fairness)

latency: venv
	$(call run_top,test_kc_latency,latency)

test-solve: venv
	$(call run_top,test_kc_solve,solve)
	@grep -h "FIGURE" $(BUILD)/solve/sim.log | sed 's/.*FIGURE/FIGURE/' || true

clean:
	rm -rf $(BUILD)

include dv/tests/dots.mk
