# line and branch coverage and the RTL cover properties of the top-level cocotb modules under verilator

COV_DIR := $(BUILD)/coverage
COV_OBJ := $(COV_DIR)/obj
COV_BIN := $(COV_OBJ)/kc_chol_tb
COV_JOBS ?= $(shell nproc)
# the top-level suites of kc_chol, the QR suites run on a model of their own testbench
COV_MODULES := $(filter-out test_kc_qr%,$(sort $(basename $(notdir $(wildcard $(CURDIR)/dv/tests/test_kc_*.py)))))
COV_RUNS := $(COV_MODULES:%=$(COV_DIR)/%)
COV_CONFIG = $(VENV_PY) -m cocotb_tools.config

# a second model with two dot units runs the modules that reach the issue passes
COV_D2_DIR := $(COV_DIR)/d2
COV_D2_OBJ := $(COV_D2_DIR)/obj
COV_D2_BIN := $(COV_D2_OBJ)/kc_chol_tb
COV_D2_MODULES := test_kc_chol test_kc_solve
COV_D2_RUNS := $(COV_D2_MODULES:%=$(COV_D2_DIR)/%)

# the QR engine on its own testbench, with the measured targets left out
COV_QR_DIR := $(COV_DIR)/qr
COV_QR_OBJ := $(COV_QR_DIR)/obj
COV_QR_BIN := $(COV_QR_OBJ)/kc_qr_tb
COV_QR_MODULES := test_kc_qr test_kc_qr_clients test_kc_qr_traffic
COV_QR_RUNS := $(COV_QR_MODULES:%=$(COV_QR_DIR)/%)

.PHONY: coverage-qr coverage-runs coverage-qr-runs coverage-report coverage-qr-report coverage-force

# both models build and run together, then each block is judged on its own data
coverage: venv
	@$(MAKE) --no-print-directory -j$(COV_JOBS) coverage-runs coverage-qr-runs
	@$(MAKE) --no-print-directory -k coverage-report coverage-qr-report

coverage-qr: venv
	@$(MAKE) --no-print-directory -j$(COV_JOBS) coverage-qr-runs
	@$(MAKE) --no-print-directory coverage-qr-report

coverage-report:
	@verilator_coverage --write $(COV_DIR)/merged.dat $(COV_RUNS:%=%/coverage.dat) \
	  $(COV_D2_RUNS:%=%/coverage.dat)
	@verilator_coverage --annotate $(COV_DIR)/annotated $(COV_DIR)/merged.dat > /dev/null
	@$(VENV_PY) dv/coverage/kc_coverage_report.py $(COV_DIR)/merged.dat $(COV_RUNS) $(COV_D2_RUNS) \
	  --block chol --missed $(COV_DIR)/missed.txt

coverage-qr-report:
	@verilator_coverage --write $(COV_QR_DIR)/merged.dat $(COV_QR_RUNS:%=%/coverage.dat)
	@verilator_coverage --annotate $(COV_QR_DIR)/annotated $(COV_QR_DIR)/merged.dat > /dev/null
	@$(VENV_PY) dv/coverage/kc_coverage_report.py $(COV_QR_DIR)/merged.dat $(COV_QR_RUNS) \
	  --block qr --missed $(COV_QR_DIR)/missed.txt

coverage-runs: $(COV_RUNS:%=%/coverage.dat) $(COV_D2_RUNS:%=%/coverage.dat)

coverage-qr-runs: $(COV_QR_RUNS:%=%/coverage.dat)

# model of top $(3) from file list $(4) with the signal file $(5), in folder $(1) with the extra options $(2)
define cov_model
@echo "building $(1)/$(3)"
@mkdir -p $(1)
@libs=$$($(COV_CONFIG) --lib-dir) && \
verilator --cc --exe --vpi --prefix Vtop --top-module $(3) -o $(3) -Mdir $(1) $(2) \
  --assert --coverage-line --coverage-user --timescale 1ns/1ps -I$(CURDIR)/rtl \
  --output-split 1000 --output-split-cfuncs 200 \
  -LDFLAGS "-Wl,-rpath,$$libs -L$$libs -lcocotbvpi_verilator" \
  $(CURDIR)/rtl/kc_lint.vlt $(CURDIR)/dv/coverage/$(5) \
  $$($(COV_CONFIG) --share)/lib/verilator/verilator.cpp -F $(4) \
  > $(1)/verilate.log 2>&1 || { tail -n 40 $(1)/verilate.log; exit 1; }
@$(MAKE) -C $(1) -f Vtop.mk OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1 \
  > $(1)/compile.log 2>&1 || { tail -n 40 $(1)/compile.log; exit 1; }
endef

# model with coverage and assertions
# Verilator runs every time because it skips itself when no input changed, and a date
# comparison here misses an edit made while the previous build was reading the sources.
$(COV_BIN): $(VENV)/.done coverage-force
	$(call cov_model,$(COV_OBJ),,kc_chol_tb,$(TB_F),kc_coverage.vlt)

$(COV_D2_BIN): $(VENV)/.done coverage-force
	$(call cov_model,$(COV_D2_OBJ),-GNumDotUnits=2,kc_chol_tb,$(TB_F),kc_coverage.vlt)

$(COV_QR_BIN): $(VENV)/.done coverage-force
	$(call cov_model,$(COV_QR_OBJ),,kc_qr_tb,$(CURDIR)/dv/tb/kc_qr_tb.f,kc_qr_coverage.vlt)

# one cocotb module per run folder
# inertial writes trusted, as in cocotb's own verilator flow
$(COV_DIR)/%/coverage.dat: $(COV_BIN) coverage-force
	@rm -rf $(@D) && mkdir -p $(@D) && cd $(@D) && \
	  COCOTB_TEST_MODULES=$* COCOTB_TOPLEVEL=kc_chol_tb TOPLEVEL_LANG=verilog \
	  COCOTB_TRUST_INERTIAL_WRITES=1 PYGPI_PYTHON_BIN=$(VENV_PY) \
	  GPI_USERS="$$($(COV_CONFIG) --libpython);$$($(COV_CONFIG) --pygpi-entry-point)" \
	  PYTHONPATH=$(CURDIR)/dv/tests:$(CURDIR)/dv/model $(EXTRA_ENV) \
	  $(COV_BIN) +verilator+coverage+file+coverage.dat > sim.log 2>&1; \
	  status=$$?; echo "$*: $$(grep -o 'TESTS=.*SKIP=[0-9]*' sim.log)"; exit $$status

$(COV_D2_DIR)/%/coverage.dat: $(COV_D2_BIN) coverage-force
	@rm -rf $(@D) && mkdir -p $(@D) && cd $(@D) && \
	  COCOTB_TEST_MODULES=$* COCOTB_TOPLEVEL=kc_chol_tb TOPLEVEL_LANG=verilog KC_DOT_UNITS=2 \
	  COCOTB_TRUST_INERTIAL_WRITES=1 PYGPI_PYTHON_BIN=$(VENV_PY) \
	  GPI_USERS="$$($(COV_CONFIG) --libpython);$$($(COV_CONFIG) --pygpi-entry-point)" \
	  PYTHONPATH=$(CURDIR)/dv/tests:$(CURDIR)/dv/model $(EXTRA_ENV) \
	  $(COV_D2_BIN) +verilator+coverage+file+coverage.dat > sim.log 2>&1; \
	  status=$$?; echo "$*, two dot units: $$(grep -o 'TESTS=.*SKIP=[0-9]*' sim.log)"; exit $$status

$(COV_QR_DIR)/%/coverage.dat: $(COV_QR_BIN) coverage-force
	@rm -rf $(@D) && mkdir -p $(@D) && cd $(@D) && \
	  COCOTB_TEST_MODULES=$* COCOTB_TOPLEVEL=kc_qr_tb TOPLEVEL_LANG=verilog \
	  COCOTB_TRUST_INERTIAL_WRITES=1 PYGPI_PYTHON_BIN=$(VENV_PY) \
	  GPI_USERS="$$($(COV_CONFIG) --libpython);$$($(COV_CONFIG) --pygpi-entry-point)" \
	  PYTHONPATH=$(CURDIR)/dv/tests:$(CURDIR)/dv/model $(EXTRA_ENV) \
	  $(COV_QR_BIN) +verilator+coverage+file+coverage.dat > sim.log 2>&1; \
	  status=$$?; echo "$*, QR engine: $$(grep -o 'TESTS=.*SKIP=[0-9]*' sim.log)"; exit $$status

coverage-force:
