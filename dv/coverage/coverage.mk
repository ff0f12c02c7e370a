# line and branch coverage and the RTL cover properties of the top-level cocotb modules under verilator

COV_DIR := $(BUILD)/coverage
COV_OBJ := $(COV_DIR)/obj
COV_BIN := $(COV_OBJ)/kc_chol_tb
COV_JOBS ?= $(shell nproc)
COV_MODULES := $(sort $(basename $(notdir $(wildcard $(CURDIR)/dv/tests/test_kc_*.py))))
COV_RUNS := $(COV_MODULES:%=$(COV_DIR)/%)
COV_CONFIG = $(VENV_PY) -m cocotb_tools.config

.PHONY: coverage-runs coverage-force

coverage: venv
	@$(MAKE) --no-print-directory -j$(COV_JOBS) coverage-runs
	@verilator_coverage --write $(COV_DIR)/merged.dat $(COV_RUNS:%=%/coverage.dat)
	@verilator_coverage --annotate $(COV_DIR)/annotated $(COV_DIR)/merged.dat > /dev/null
	@$(VENV_PY) dv/coverage/kc_coverage_report.py $(COV_DIR)/merged.dat $(COV_RUNS) \
	  --missed $(COV_DIR)/missed.txt

coverage-runs: $(COV_RUNS:%=%/coverage.dat)

# model with coverage and assertions
# Verilator runs every time because it skips itself when no input changed, and a date
# comparison here misses an edit made while the previous build was reading the sources.
$(COV_BIN): $(VENV)/.done coverage-force
	@echo "building $(COV_BIN)"
	@mkdir -p $(COV_DIR)
	@libs=$$($(COV_CONFIG) --lib-dir) && \
	verilator --cc --exe --vpi --prefix Vtop --top-module kc_chol_tb -o kc_chol_tb -Mdir $(COV_OBJ) \
	  --assert --coverage-line --coverage-user --timescale 1ns/1ps -I$(CURDIR)/rtl \
	  --output-split 1000 --output-split-cfuncs 200 \
	  -LDFLAGS "-Wl,-rpath,$$libs -L$$libs -lcocotbvpi_verilator" \
	  $(CURDIR)/rtl/kc_lint.vlt $(CURDIR)/dv/coverage/kc_coverage.vlt \
	  $$($(COV_CONFIG) --share)/lib/verilator/verilator.cpp -F $(TB_F) \
	  > $(COV_DIR)/verilate.log 2>&1 || { tail -n 40 $(COV_DIR)/verilate.log; exit 1; }
	@$(MAKE) -C $(COV_OBJ) -f Vtop.mk OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1 \
	  > $(COV_DIR)/compile.log 2>&1 || { tail -n 40 $(COV_DIR)/compile.log; exit 1; }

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

coverage-force:
