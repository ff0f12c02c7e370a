# constrained-random soaks of both blocks, one simulator run per seed in its own folder

SEEDS ?= 4
SOAK_PARALLEL ?= 3
SOAK_WALL ?= 1800

SOAK_JOBS ?= 60
SOAK_CI_SEEDS := 1 2 3 4
SOAK_DIR = $(BUILD)/soak
SOAK_TB_F ?= $(TB_F)
SOAK_PROBE_DIR = $(BUILD)/soak_probe
SOAK_PROBE_JOBS := 20

SOAK_QR_JOBS ?= 16
SOAK_QR_CI_SEEDS := 1 2 3 4
SOAK_QR_DIR = $(BUILD)/soak_qr
SOAK_QR_TB_F ?= $(CURDIR)/dv/tb/kc_qr_tb.f
SOAK_QR_PROBE_DIR = $(BUILD)/soak_qr_probe
SOAK_QR_PROBE_JOBS := 16

# under make -j the seeds share its job slots
soak_parallel = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(SOAK_PARALLEL))

# SEEDS=N runs seeds 1 to N, a list of two or more runs those seeds, SEED=K runs seed K alone
soak_list = $(strip $(if $(SEED),$(SEED),$(if $(word 2,$(SEEDS)),$(SEEDS),$(shell seq 1 $(SEEDS)))))

.PHONY: soak-force

soak-force:

# the targets of one block's soak: $(call soak_rules,target,variable prefix,testbench top,cocotb module,
# cocotb test,block file list,block name for the check)
#
# the simulator exits non-zero after a failed assertion while the cocotb test still
# passes, so the exit status is kept for the check and never stops the other seeds,
# and the wall limit ends a run that hangs without advancing simulated time
#
# the selfcheck runs a copy of the testbench whose added assertion fires at every record
# write, to show that a failed assertion fails a seed although its cocotb test passes
define soak_rules
.PHONY: $(1) $(1)-ci $(1)-runs $(1)-selfcheck

$(1): venv
	@mkdir -p $$($(2)_DIR)
	@$$(MAKE) --no-print-directory $$(soak_parallel) $(1)-runs SOAK_LIST="$$(soak_list)"
	@$$(VENV_PY) dv/tests/kc_soak_check.py --block $(7) --summary $$($(2)_DIR) $$(soak_list)

$(1)-ci: venv
	@$$(MAKE) --no-print-directory $(1) SEEDS="$$($(2)_CI_SEEDS)" SEED=

$(1)-runs: $$(foreach seed,$$(SOAK_LIST),$$($(2)_DIR)/seed_$$(seed)/outcome.txt)

$$($(2)_DIR)/seed_%/outcome.txt: soak-force
	@rm -f $$@ $$(@D)/exit_status
	@export KC_SOAK_SEED=$$* KC_SOAK_JOBS=$$($(2)_JOBS); \
	  timeout -k 10 $$(SOAK_WALL) sh -c '$$(call sim_cocotb,$$(@D),$$($(2)_TB_F),$(3),$(4),$$(CURDIR)/dv/tests:$$(CURDIR)/dv/model)' \
	  > /dev/null 2>&1; echo $$$$? > $$(@D)/exit_status
	@$$(VENV_PY) dv/tests/kc_soak_check.py --block $(7) $$(@D) $$*

$(1)-selfcheck: venv
	@mkdir -p $$($(2)_PROBE_DIR)
	@sed -e '1i `include "kc_assert.svh"' \
	  -e 's/^endmodule/  logic clk_i;\n  assign clk_i = clk;\n  `KC_ASSERT(soak_probe_a, !(m_axi_awvalid \&\& m_axi_awready \&\& m_axi_awid != 0))\nendmodule/' \
	  dv/tb/$(3).sv > $$($(2)_PROBE_DIR)/$(3).sv
	@printf -- '-F $$(CURDIR)/$(6)\n$$($(2)_PROBE_DIR)/$(3).sv\n' > $$($(2)_PROBE_DIR)/$(3).f
	@if $$(MAKE) --no-print-directory $(1) SEED=1 $(2)_JOBS=$$($(2)_PROBE_JOBS) BUILD=$$($(2)_PROBE_DIR) \
	  VENV=$$(VENV) $(2)_TB_F=$$($(2)_PROBE_DIR)/$(3).f > $$($(2)_PROBE_DIR)/soak.log 2>&1; then \
	  cat $$($(2)_PROBE_DIR)/soak.log; echo "$(1)-selfcheck: the seed passed despite a failed assertion"; exit 1; fi
	@grep "outcome FAIL .*assertion failures ($(3).soak_probe_a" $$($(2)_PROBE_DIR)/soak.log | \
	  grep -qv "$(5) failed" || \
	  { cat $$($(2)_PROBE_DIR)/soak.log; echo "$(1)-selfcheck: the seed did not fail on the assertion alone"; exit 1; }
	@grep -m1 "outcome FAIL" $$($(2)_PROBE_DIR)/soak.log
	@echo "$(1)-selfcheck: a failed assertion fails the seed"
endef

$(eval $(call soak_rules,soak,SOAK,kc_chol_tb,test_kc_soak,test_soak,rtl/kc_chol.f,chol))
$(eval $(call soak_rules,soak-qr,SOAK_QR,kc_qr_tb,test_kc_qr_soak,test_qr_soak,rtl/kc_qr.f,qr))
