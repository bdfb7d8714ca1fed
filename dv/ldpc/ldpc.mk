# LDPC decoder pool build and test

LDPC_RTL_LIST := rtl/rb_ldpc.f
LDPC_CORE_TB_LIST := dv/ldpc/tb/rb_ldpc_core_tb.f
LDPC_TB_LIST := dv/ldpc/tb/rb_ldpc_tb.f
LDPC_LINT_WAIVERS := dv/ldpc/rb_ldpc_lint.vlt
LDPC_TB_LINT_WAIVERS := dv/ldpc/tb/rb_ldpc_lint_tb.vlt
LDPC_BUILD := $(BUILD)/ldpc
LDPC_CORE_BIN := $(LDPC_BUILD)/rb_ldpc_core_tb/rb_ldpc_core_tb
LDPC_TB_BIN := $(LDPC_BUILD)/rb_ldpc_tb/rb_ldpc_tb
LDPC_CASE_SRC := dv/tests/cases/ldpc
LDPC_CASE_BUILD := $(LDPC_BUILD)/cases
LDPC_GEN := dv/ldpc/model/ldpcgen.py
LDPC_MODEL_FILES := $(LDPC_GEN) $(wildcard dv/ldpc/model/*.py) $(wildcard $(LDPC_CASE_SRC)/codes/*)

# Core cases, each run in the core testbench, and top-level cases, each run in the pool's
# testbench, all of them in Verilator and in the simulator.
LDPC_CORE_CASES ?= ldpc_core_shared ldpc_core_full_layer ldpc_core_short_after_long ldpc_core_dup \
	ldpc_core_z8 ldpc_core_z27 ldpc_core_z64 ldpc_core_mb2 ldpc_core_noconv ldpc_core_et1 \
	ldpc_core_ref
LDPC_TOP_CASES ?= ldpc_ref_codes ldpc_mixed ldpc_z_odd ldpc_both_busy ldpc_err_format \
	ldpc_reconfig ldpc_table_stall ldpc_regs ldpc_out_hold ldpc_races \
	ldpc_first_clock

# Top-level cases also run with a reset after this percentage of their input beats, then again
# from the register setup in the first clock after the release.
LDPC_RESET_CASES ?= ldpc_mixed ldpc_both_busy ldpc_reconfig ldpc_out_hold ldpc_first_clock
LDPC_RESET_AT ?= 40

LDPC_VL_TESTS := $(LDPC_CORE_CASES:%=%.ldpc-core-verilator) $(LDPC_TOP_CASES:%=%.ldpc-verilator) \
	$(LDPC_RESET_CASES:%=%.ldpc-reset-verilator)
LDPC_TEST_NAMES := $(LDPC_VL_TESTS) $(LDPC_CORE_CASES:%=%.ldpc-core-sim) \
	$(LDPC_TOP_CASES:%=%.ldpc-sim) $(LDPC_RESET_CASES:%=%.ldpc-reset-sim)
TEST_NAMES += $(LDPC_TEST_NAMES)
COV_TESTS += $(filter-out $(KNOWN_FAIL:%=%.%),$(LDPC_VL_TESTS))
KNOWN_ISSUE_DOCS += doc/ldpc/verification.rst

.PHONY: ldpc-lint ldpc-elab ldpc-test

-include dv/ldpc/model/model.mk

# lint and design check

# The main Makefile reads this file before tools/tools.mk and its own run_test, so SIM_RUN,
# ELAB_RUN_FOR and run_test appear only in recipes.

lint: ldpc-lint
elab: ldpc-elab

ldpc-lint:
	@echo "lint: LDPC pool in Verilator"
	$(VERILATOR) --lint-only -Wall $(LDPC_LINT_WAIVERS) --top-module rb_ldpc -f $(LDPC_RTL_LIST) -f $(MACRO_LIST)
	@echo "lint: LDPC pool in slang"
	$(SLANG) --top rb_ldpc -Wextra -Werror -f $(SLANG_WAIVERS) -f $(LDPC_RTL_LIST) -f $(MACRO_LIST)
	@echo "lint: LDPC core testbench in Verilator"
	$(VERILATOR) --lint-only -Wall --timing --timescale 1ps/1ps $(LDPC_LINT_WAIVERS) $(TB_LINT_WAIVERS) \
	  $(LDPC_TB_LINT_WAIVERS) --top-module rb_ldpc_core_tb -f $(LDPC_CORE_TB_LIST)
	@echo "lint: LDPC core testbench in slang"
	$(SLANG) --top rb_ldpc_core_tb -Wextra -Werror --timescale 1ps/1ps -f $(SLANG_WAIVERS) \
	  -f $(TB_SLANG_WAIVERS) -f $(LDPC_CORE_TB_LIST)
	@echo "lint: LDPC pool testbench in Verilator"
	$(VERILATOR) --lint-only -Wall --timing --timescale 1ps/1ps $(LDPC_LINT_WAIVERS) $(TB_LINT_WAIVERS) \
	  $(LDPC_TB_LINT_WAIVERS) --top-module rb_ldpc_tb -f $(LDPC_TB_LIST)
	@echo "lint: LDPC pool testbench in slang"
	$(SLANG) --top rb_ldpc_tb -Wextra -Werror --timescale 1ps/1ps -f $(SLANG_WAIVERS) \
	  -f $(TB_SLANG_WAIVERS) -f $(LDPC_TB_LIST)

ldpc-elab:
	@echo "elab: LDPC pool"
	$(call ELAB_RUN_FOR,rb_ldpc,$(LDPC_RTL_LIST))
	@echo "elab: LDPC pool passed"

# Verilator builds, one per testbench for all of its cases, with the Makefile's verilate
$(LDPC_CORE_BIN): $(VL_TEST_DEPS) FORCE
	$(call verilate,rb_ldpc_core_tb,$(LDPC_CORE_TB_LIST),$(@D),$(@F))

$(LDPC_TB_BIN): $(VL_TEST_DEPS) FORCE
	$(call verilate,rb_ldpc_tb,$(LDPC_TB_LIST),$(@D),$(@F))

# Generate a case with the model: core.txt for a core case, the five files of a top-level case.
# $(1) case name
define ldpc_generate
	@echo "generate LDPC case $(1)"
	@rm -rf $(LDPC_CASE_BUILD)/$(1) && mkdir -p $(LDPC_CASE_BUILD)
	@$(PYTHON) $(LDPC_GEN) $(LDPC_CASE_SRC)/$(1).json $(LDPC_CASE_BUILD)/$(1) \
	  > $(LDPC_CASE_BUILD)/$(1).log 2>&1 || { tail -n 20 $(LDPC_CASE_BUILD)/$(1).log; exit 1; }
	@tail -n 1 $(LDPC_CASE_BUILD)/$(1).log
endef

$(LDPC_CASE_BUILD)/%/core.txt: $(LDPC_CASE_SRC)/%.json $(LDPC_MODEL_FILES)
	$(call ldpc_generate,$*)

$(LDPC_CASE_BUILD)/%/out.txt: $(LDPC_CASE_SRC)/%.json $(LDPC_MODEL_FILES)
	$(call ldpc_generate,$*)

# results
$(RESULTS)/%.ldpc-core-verilator.result: $(LDPC_CASE_BUILD)/%/core.txt $(LDPC_CORE_BIN) FORCE
	$(call run_test,$*.ldpc-core-verilator,$(LDPC_CORE_BIN) +case=$(LDPC_CASE_BUILD)/$* +seed=$(SEED) $(VL_RUN_FLAGS) $(VL_COV_RUN),rb_ldpc_core_tb)

$(RESULTS)/%.ldpc-core-sim.result: $(LDPC_CASE_BUILD)/%/core.txt FORCE
	$(call run_test,$*.ldpc-core-sim,$(call SIM_RUN,$(LDPC_CORE_TB_LIST),rb_ldpc_core_tb,$(SEED)) +case=$(LDPC_CASE_BUILD)/$* +seed=$(SEED),rb_ldpc_core_tb)

$(RESULTS)/%.ldpc-verilator.result: $(LDPC_CASE_BUILD)/%/out.txt $(LDPC_TB_BIN) FORCE
	$(call run_test,$*.ldpc-verilator,$(LDPC_TB_BIN) +case=$(LDPC_CASE_BUILD)/$* +seed=$(SEED) $(VL_RUN_FLAGS) $(VL_COV_RUN),rb_ldpc_tb)

$(RESULTS)/%.ldpc-sim.result: $(LDPC_CASE_BUILD)/%/out.txt FORCE
	$(call run_test,$*.ldpc-sim,$(call SIM_RUN,$(LDPC_TB_LIST),rb_ldpc_tb,$(SEED)) +case=$(LDPC_CASE_BUILD)/$* +seed=$(SEED),rb_ldpc_tb)

$(RESULTS)/%.ldpc-reset-verilator.result: $(LDPC_CASE_BUILD)/%/out.txt $(LDPC_TB_BIN) FORCE
	$(call run_test,$*.ldpc-reset-verilator,$(LDPC_TB_BIN) +case=$(LDPC_CASE_BUILD)/$* +seed=$(SEED) +reset_at=$(LDPC_RESET_AT) $(VL_RUN_FLAGS) $(VL_COV_RUN),rb_ldpc_tb)

$(RESULTS)/%.ldpc-reset-sim.result: $(LDPC_CASE_BUILD)/%/out.txt FORCE
	$(call run_test,$*.ldpc-reset-sim,$(call SIM_RUN,$(LDPC_TB_LIST),rb_ldpc_tb,$(SEED)) +case=$(LDPC_CASE_BUILD)/$* +seed=$(SEED) +reset_at=$(LDPC_RESET_AT),rb_ldpc_tb)

# One case alone, failing on a mismatch: make <case>.<kind> with the kinds above.
%.ldpc-core-verilator: $(RESULTS)/%.ldpc-core-verilator.result
	@grep -qx PASS $<

%.ldpc-core-sim: $(RESULTS)/%.ldpc-core-sim.result
	@grep -qx PASS $<

%.ldpc-verilator: $(RESULTS)/%.ldpc-verilator.result
	@grep -qx PASS $<

%.ldpc-sim: $(RESULTS)/%.ldpc-sim.result
	@grep -qx PASS $<

%.ldpc-reset-verilator: $(RESULTS)/%.ldpc-reset-verilator.result
	@grep -qx PASS $<

%.ldpc-reset-sim: $(RESULTS)/%.ldpc-reset-sim.result
	@grep -qx PASS $<

# Every LDPC test, with a line per result: make -k ldpc-test.
ldpc-test: $(LDPC_TEST_NAMES:%=$(RESULTS)/%.result)
	@failed=0; for test in $(LDPC_TEST_NAMES); do \
	  result=$$(cat $(RESULTS)/$$test.result); echo "$$result $$test"; \
	  [ "$$result" = PASS ] || failed=$$((failed + 1)); \
	done; echo "$$failed of $(words $(LDPC_TEST_NAMES)) LDPC tests failed"; [ $$failed -eq 0 ]
-include dv/ldpc/perf.mk
