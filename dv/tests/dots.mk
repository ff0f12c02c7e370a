# top-level suites on a build with fewer dot units, the count is the stem: make test-top-d2

DOT_COUNTS := 1 2 4

# counts the block can be built with
define at_dots
$(if $(filter $(1),$(DOT_COUNTS)),,$(error no build with $(1) dot units, only $(DOT_COUNTS)))
endef

# the top parameter and the count the tests expect
test-top-d% test-random-init-d% test-clients-d% test-solve-d% perf-batch-d% latency-d%: SIM_ARGS += $(call sim_param,NumDotUnits,$*)
test-top-d% test-random-init-d% test-clients-d% test-solve-d% perf-batch-d% latency-d%: export KC_DOT_UNITS = $*

test-top-d%: venv
	$(call at_dots,$*)
	$(call run_top,test_kc_chol,top_d$*)

# rows of skipped bank groups keep their random start value in the residual buffer
test-random-init-d%: SIM_ARGS += $(RANDOM_INIT_ARGS)
test-random-init-d%: venv
	$(call at_dots,$*)
	$(call run_top,test_kc_chol,top_random_d$*)

test-clients-d%: venv
	$(call at_dots,$*)
	$(call run_top,test_kc_clients,clients_d$*)
	@grep -h "FIGURE" $(BUILD)/clients_d$*/sim.log | sed 's/.*FIGURE/FIGURE/' || true

test-solve-d%: venv
	$(call at_dots,$*)
	$(call run_top,test_kc_solve,solve_d$*)
	@grep -h "FIGURE" $(BUILD)/solve_d$*/sim.log | sed 's/.*FIGURE/FIGURE/' || true

# figures only, the targets belong to the full block
perf-batch-d%: venv
	$(call at_dots,$*)
	$(call run_top,test_kc_perf,perf_d$*)
	@grep -h "FIGURE" $(BUILD)/perf_d$*/sim.log | sed 's/.*FIGURE/FIGURE/' || true

latency-d%: venv
	$(call at_dots,$*)
	$(call run_top,test_kc_latency,latency_d$*)
	@grep -h "FIGURE" $(BUILD)/latency_d$*/sim.log | sed 's/.*FIGURE/FIGURE/' || true

test: test-top-d2 test-clients-d2 test-solve-d2 test-top-d4 test-top-d1 test-random-init-d4
perf-batch: perf-batch-d2
latency: latency-d2
