PYTHON ?= python3
BUILD ?= $(CURDIR)/build
VENV := $(BUILD)/venv
VENV_PY := $(VENV)/bin/python
RTL_F := $(CURDIR)/rtl/kc_chol.f
TB_F := $(CURDIR)/dv/tb/kc_chol_tb.f
TOP := kc_chol

include tools/tools.mk

.PHONY: all lint test elab venv test-top test-rsqrt test-dot clean

all: lint test elab

venv: $(VENV)/.done

$(VENV)/.done: dv/requirements.txt
	$(PYTHON) -m venv $(VENV)
	$(VENV_PY) -m pip install --quiet --disable-pip-version-check -r dv/requirements.txt
	touch $@

# lint
lint:
	verilator --lint-only -Wall -Irtl rtl/kc_lint.vlt -F $(RTL_F) --top-module $(TOP)
	slang -q -Irtl -F $(RTL_F) --top $(TOP)

# structural checks
elab:
	$(call elab_check,$(RTL_F),$(TOP))

# unit and top-level tests
test: test-rsqrt test-dot test-top

test-rsqrt:
	$(call sim_sv,$(BUILD)/rsqrt,$(CURDIR)/dv/unit/rsqrt/tb_kc_rsqrt.f,tb_kc_rsqrt,1)

test-dot: venv
	$(call sim_cocotb,$(BUILD)/dot,$(CURDIR)/dv/unit/dot/tb_kc_dot_array.f,kc_dot_array,test_kc_dot_array,$(CURDIR)/dv/unit/dot:$(CURDIR)/dv/model)
	$(VENV_PY) dv/check_results.py $(BUILD)/dot/results.xml

TOP_TESTS ?= test_kc_chol
test-top: venv
	$(call sim_cocotb,$(BUILD)/top,$(TB_F),kc_chol_tb,$(TOP_TESTS),$(CURDIR)/dv/tests:$(CURDIR)/dv/model)
	$(VENV_PY) dv/check_results.py $(BUILD)/top/results.xml

clean:
	rm -rf $(BUILD)
