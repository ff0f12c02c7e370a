# top-level suites of the QR engine

QR_TB_F := $(CURDIR)/dv/tb/kc_qr_tb.f

.PHONY: check-qr-model test-qr test-qr-clients

# cocotb module $(1) on the QR testbench in build folder $(2)
define run_qr
$(call sim_cocotb,$(BUILD)/$(2),$(QR_TB_F),kc_qr_tb,$(1),$(CURDIR)/dv/tests:$(CURDIR)/dv/model)
$(VENV_PY) dv/check_results.py $(BUILD)/$(2)/results.xml
endef

check-qr-model: venv
	cd dv/model && $(VENV_PY) check_qr_model.py

test-qr: venv check-qr-model
	$(call run_qr,test_kc_qr,qr)

test-qr-clients: venv
	$(call run_qr,test_kc_qr_clients,qr_clients)
	@grep -h "FIGURE" $(BUILD)/qr_clients/sim.log | sed 's/.*FIGURE/FIGURE/' || true
