MUTANT_JOBS ?= 8
MUTANT_TIMEOUT ?= 600

mutants: venv
	$(VENV_PY) dv/mutants/run_mutants.py --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	  --build $(BUILD)/mutants --venv $(VENV)

test-mutants: venv
	$(call run_top,test_kc_mutants,mutant_tests)
