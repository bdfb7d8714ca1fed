# Reference model targets

PYTHON ?= python3
MODEL_DIR := dv/model
CASE_DIR := dv/tests/cases
MODEL_BUILD := build/model
CASES_BUILD := build/cases
MODEL_CASES := $(basename $(notdir $(wildcard $(CASE_DIR)/*.json)))

.PHONY: model-check model-crc-vectors model-cases model-rx-cases model-mer model-detect model-false

# Check the model against galois and zlib, and the committed CRC vectors
# against their generator.
model-check:
	$(PYTHON) $(MODEL_DIR)/selftest.py
	mkdir -p $(MODEL_BUILD)
	$(PYTHON) $(MODEL_DIR)/gen_crc_vectors.py $(MODEL_BUILD)/crc_vectors.txt
	diff -q $(CASE_DIR)/crc_vectors.txt $(MODEL_BUILD)/crc_vectors.txt

model-crc-vectors:
	$(PYTHON) $(MODEL_DIR)/gen_crc_vectors.py $(CASE_DIR)/crc_vectors.txt

model-cases: $(addprefix $(CASES_BUILD)/,$(addsuffix /expected.txt,$(MODEL_CASES)))

$(CASES_BUILD)/%/expected.txt: $(CASE_DIR)/%.json $(wildcard $(MODEL_DIR)/*.py)
	$(PYTHON) $(MODEL_DIR)/rbgen.py $< $(CASES_BUILD)/$*

# Run the floating-point receiver over every case and compare with its
# expected records.
model-rx-cases: model-cases
	set -e; for c in $(MODEL_CASES); do $(PYTHON) $(MODEL_DIR)/rxcase.py $(CASES_BUILD)/$$c; done

# Floating-point receiver baselines, several minutes each
model-mer:
	$(PYTHON) $(MODEL_DIR)/baselines.py mer --ebn0 2.75 3.0 3.25 3.5 3.75 4.0 4.25

model-detect:
	$(PYTHON) $(MODEL_DIR)/baselines.py detect

model-false:
	$(PYTHON) $(MODEL_DIR)/baselines.py false
