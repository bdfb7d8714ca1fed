# LDPC model self-test

LDPC_MODEL_DIR := dv/ldpc/model

TEST_NAMES += ldpc_model.ldpc-selftest

.PHONY: ldpc_model.ldpc-selftest

$(RESULTS)/ldpc_model.ldpc-selftest.result: FORCE
	$(call run_test,ldpc_model.ldpc-selftest,$(PYTHON) $(LDPC_MODEL_DIR)/selftest.py,ldpc_model)

ldpc_model.ldpc-selftest: $(RESULTS)/ldpc_model.ldpc-selftest.result

.PHONY: ldpc-model-fer ldpc-codes

# Frame error rates of the floating-point and bit-true decoders, about 15 minutes
ldpc-model-fer:
	$(PYTHON) $(LDPC_MODEL_DIR)/baseline.py r12_n2048:2 r34_n2048:1

ldpc-codes:
	$(PYTHON) scripts/gen_ldpc_codes.py
