# four-client traffic of the QR engine

.PHONY: test-qr-traffic

test: test-qr-traffic

test-qr-traffic: venv
	$(call run_qr,test_kc_qr_traffic,qr_traffic)
	@grep -h "FIGURE" $(BUILD)/qr_traffic/sim.log | sed 's/.*FIGURE/FIGURE/' || true
