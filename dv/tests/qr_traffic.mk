# four-client traffic of the QR engine

.PHONY: test-qr-traffic

test: test-qr-traffic

test-qr-traffic: venv
	$(call run_qr,test_kc_qr_traffic,qr_traffic)
	@grep -h "FIGURE" $(BUILD)/qr_traffic/sim.log | sed 's/.*FIGURE/FIGURE/' || true

# one test of the module in a folder of its own, for example make test-qr-traffic-landing-skid
QR_TRAFFIC_TESTS = mixed weight-change disable-drain read-error halts slot-reuse write-stall tag-limit \
	record-limit fast-responses next-cycle-responses disable-at-dispatch held-client landing-skid
QR_TRAFFIC_RUNS = $(addprefix test-qr-traffic-,$(QR_TRAFFIC_TESTS))

.PHONY: $(QR_TRAFFIC_RUNS)

$(QR_TRAFFIC_RUNS): test-qr-traffic-%: venv
	$(call run_qr,test_kc_qr_traffic,qr_traffic_$(subst -,_,$*))
	@grep -h "FIGURE" $(BUILD)/qr_traffic_$(subst -,_,$*)/sim.log | sed 's/.*FIGURE/FIGURE/' || true

$(QR_TRAFFIC_RUNS): EXTRA_ENV = COCOTB_TEST_FILTER=test_qr_traffic_$(subst -,_,$(@:test-qr-traffic-%=%))
