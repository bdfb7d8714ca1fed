# LDPC model self-test

LDPC_MODEL_DIR := dv/ldpc/model

TEST_NAMES += ldpc_model.ldpc-selftest

.PHONY: ldpc_model.ldpc-selftest

$(RESULTS)/ldpc_model.ldpc-selftest.result: FORCE
	$(call run_test,ldpc_model.ldpc-selftest,$(PYTHON) $(LDPC_MODEL_DIR)/selftest.py,ldpc_model)

ldpc_model.ldpc-selftest: $(RESULTS)/ldpc_model.ldpc-selftest.result
