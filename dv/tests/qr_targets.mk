# measured targets of the QR engine, each one test of its module

.PHONY: qr-perf-batch qr-latency qr-fairness qr-accuracy

# module $(1) on the QR testbench in build folder $(2), the test named by QR_TEST, with its figures
define qr_target
$(call sim_cocotb,$(BUILD)/$(2),$(QR_TB_F),kc_qr_tb,$(1),$(CURDIR)/dv/tests:$(CURDIR)/dv/model)
@grep -h "FIGURE\|miss:" $(BUILD)/$(2)/sim.log | sed 's/.*\(FIGURE\|miss:\)/\1/' || true
$(VENV_PY) dv/check_results.py $(BUILD)/$(2)/results.xml
endef

qr-perf-batch qr-latency qr-accuracy: EXTRA_ENV = COCOTB_TEST_FILTER=$(QR_TEST)

qr-perf-batch: QR_TEST = test_qr_batch_throughput
qr-perf-batch: venv
	$(call qr_target,test_kc_qr_perf,qr_perf_batch)

# the pattern also selects test_qr_idle_client_latency_weighted
qr-latency: QR_TEST = test_qr_idle_client_latency
qr-latency: venv
	$(call qr_target,test_kc_qr_perf,qr_latency)

# the issue share is measured on several traffic seeds, each in a folder of its own
QR_SHARE_SEEDS ?= 1301 1302 1303 1304 1305 1306
QR_SHARE_RUNS = $(addprefix qr-fairness-,$(QR_SHARE_SEEDS))

.PHONY: $(QR_SHARE_RUNS)

qr-fairness: $(QR_SHARE_RUNS)

$(QR_SHARE_RUNS): EXTRA_ENV = COCOTB_TEST_FILTER=test_qr_weighted_issue_share QR_SHARE_SEED=$(@:qr-fairness-%=%)
$(QR_SHARE_RUNS): venv
	$(call qr_target,test_kc_qr_perf,qr_fairness_$(@:qr-fairness-%=%))

qr-accuracy: QR_TEST = test_qr_random_accuracy
qr-accuracy: venv
	$(call qr_target,test_kc_qr_accuracy,qr_accuracy)

# the sharing tests at other weights, three clients and a weight change, one folder per test
QR_SHARING_TESTS = equal-weights weights-8421 three-clients weight-change
QR_SHARING_RUNS = $(addprefix qr-share-,$(QR_SHARING_TESTS))

.PHONY: qr-share $(QR_SHARING_RUNS)

qr-share: $(QR_SHARING_RUNS)

$(QR_SHARING_RUNS): qr-share-%: venv
	$(call qr_target,test_kc_qr_share,qr_share_$(subst -,_,$*))

$(QR_SHARING_RUNS): EXTRA_ENV = COCOTB_TEST_FILTER=test_qr_share_$(subst -,_,$(@:qr-share-%=%))
