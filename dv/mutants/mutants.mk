MUTANT_JOBS ?= 8
MUTANT_TIMEOUT ?= 600

mutants: venv
	$(VENV_PY) dv/mutants/run_mutants.py --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	  --build $(BUILD)/mutants --venv $(VENV)

test-mutants: venv
	$(call run_top,test_kc_mutants,mutant_tests)

# sharper QR tests that catch mutants the suites miss
.PHONY: test-qr-mutants
test: test-qr-mutants

test-qr-mutants: venv
	$(call run_qr,test_kc_qr_mutants,qr_mutants)
