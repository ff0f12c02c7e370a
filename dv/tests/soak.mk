# constrained-random soak, one simulator run per seed in its own folder

SEEDS ?= 4
SOAK_JOBS ?= 60
SOAK_PARALLEL ?= 3
SOAK_WALL ?= 1800
SOAK_CI_SEEDS := 1 2 3 4
SOAK_DIR = $(BUILD)/soak
SOAK_TB_F ?= $(TB_F)

# under make -j the seeds share its job slots
soak_parallel = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(SOAK_PARALLEL))

# SEEDS=N runs seeds 1 to N, a list of two or more runs those seeds, SEED=K runs seed K alone
soak_list = $(strip $(if $(SEED),$(SEED),$(if $(word 2,$(SEEDS)),$(SEEDS),$(shell seq 1 $(SEEDS)))))

.PHONY: soak soak-ci soak-runs soak-force soak-selfcheck

soak: venv
	@mkdir -p $(SOAK_DIR)
	@$(MAKE) --no-print-directory $(soak_parallel) soak-runs SOAK_LIST="$(soak_list)"
	@$(VENV_PY) dv/tests/kc_soak_check.py --summary $(SOAK_DIR) $(soak_list)

soak-ci: venv
	@$(MAKE) --no-print-directory soak SEEDS="$(SOAK_CI_SEEDS)" SEED=

soak-runs: $(foreach seed,$(SOAK_LIST),$(SOAK_DIR)/seed_$(seed)/outcome.txt)

# the simulator exits non-zero after a failed assertion while the cocotb test still
# passes, so the exit status is kept for the check and never stops the other seeds,
# and the wall limit ends a run that hangs without advancing simulated time
$(SOAK_DIR)/seed_%/outcome.txt: soak-force
	@rm -f $@ $(@D)/exit_status
	@export KC_SOAK_SEED=$* KC_SOAK_JOBS=$(SOAK_JOBS); \
	  timeout -k 10 $(SOAK_WALL) sh -c '$(call sim_cocotb,$(@D),$(SOAK_TB_F),kc_chol_tb,test_kc_soak,$(CURDIR)/dv/tests:$(CURDIR)/dv/model)' \
	  > /dev/null 2>&1; echo $$? > $(@D)/exit_status
	@$(VENV_PY) dv/tests/kc_soak_check.py $(@D) $*

soak-force:

# a copy of the testbench whose added assertion fires at every record write, to show
# that a failed assertion fails a soak seed although its cocotb test passes
SOAK_PROBE_DIR = $(BUILD)/soak_probe

soak-selfcheck: venv
	@mkdir -p $(SOAK_PROBE_DIR)
	@sed -e '1i `include "kc_assert.svh"' \
	  -e 's/^endmodule/  logic clk_i;\n  assign clk_i = clk;\n  `KC_ASSERT(soak_probe_a, !(m_axi_awvalid \&\& m_axi_awready \&\& m_axi_awid != 0))\nendmodule/' \
	  dv/tb/kc_chol_tb.sv > $(SOAK_PROBE_DIR)/kc_chol_tb.sv
	@printf -- '-F $(CURDIR)/rtl/kc_chol.f\n$(SOAK_PROBE_DIR)/kc_chol_tb.sv\n' > $(SOAK_PROBE_DIR)/kc_chol_tb.f
	@if $(MAKE) --no-print-directory soak SEED=1 SOAK_JOBS=20 BUILD=$(SOAK_PROBE_DIR) VENV=$(VENV) \
	  SOAK_TB_F=$(SOAK_PROBE_DIR)/kc_chol_tb.f > $(SOAK_PROBE_DIR)/soak.log 2>&1; then \
	  cat $(SOAK_PROBE_DIR)/soak.log; echo "soak-selfcheck: the seed passed despite a failed assertion"; exit 1; fi
	@grep "outcome FAIL .*assertion failures (kc_chol_tb.soak_probe_a" $(SOAK_PROBE_DIR)/soak.log | \
	  grep -qv "test_soak failed" || \
	  { cat $(SOAK_PROBE_DIR)/soak.log; echo "soak-selfcheck: the seed did not fail on the assertion alone"; exit 1; }
	@grep -m1 "outcome FAIL" $(SOAK_PROBE_DIR)/soak.log
	@echo "soak-selfcheck: a failed assertion fails the seed"
