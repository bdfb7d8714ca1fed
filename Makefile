# Runner-BDM build and test

SHELL := /bin/bash
.DEFAULT_GOAL := all
.DELETE_ON_ERROR:
.SECONDARY:

PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
SEED ?= 1
# compiler jobs of a one-step Verilator build
JOBS ?= $(shell nproc)
RUN_TIMEOUT ?= 900
# full_load ran about 17 minutes on a loaded machine, past RUN_TIMEOUT.
LOAD_TIMEOUT ?= 3600

BUILD := build
RESULTS := $(BUILD)/test
TB_BUILD := $(BUILD)/rb_tb
TB_BIN := $(TB_BUILD)/rb_tb
UNIT_BUILD := $(BUILD)/unit
TOP_CASE_SRC := dv/tests/cases
TOP_CASE_BUILD := $(BUILD)/cases

RTL_LIST := rtl/rb_top.f
MACRO_LIST := rtl/rb_macros_sim.f
TB_LIST := dv/tb/rb_tb.f
LINT_WAIVERS := dv/tb/rb_lint.vlt
TB_LINT_WAIVERS := dv/tb/rb_lint_tb.vlt
SLANG_WAIVERS := dv/tb/rb_slang.f
TB_SLANG_WAIVERS := dv/tb/rb_slang_tb.f
LANE_LIST := dv/tb/lane/rb_lane_tb.f
LANE_LINT_WAIVERS := dv/tb/lane/rb_lane_lint.vlt
LANE_BUILD := $(BUILD)/rb_lane_tb
LANE_BIN := $(LANE_BUILD)/rb_lane_tb
LANE_CASE_BUILD := $(BUILD)/lane

# Top-level cases in Verilator, the cases also run in the simulator, and the known failures
# (each also under Known issues in KNOWN_ISSUE_DOCS).
TOP_CASES ?= one_burst_r12 eight_msg_r12 offsets_10db phase_sweep punct_crc32 reserved_rate \
	shuffled_order hazard_round_robin back_to_back punct_rates header_errors lane_error reconfig \
	axi_error_restart ring_stop_restart reset_traffic axi_stall_overflow pm_wrap_r12 register_access \
	crc_alarm back_to_back_busy back_to_back_stall crc_reprogram reset_busy_ports irq_coalesce \
	noiseless_rates silence message_counts axi_error_noisy ring_stop_noisy reconfig_noisy \
	irq_coalesce_noisy register_sweep register_unmapped stats_aligned stats_overlap \
	ring_restart_readback disable_last_record reenable_first_record
SIM_CASES ?= one_burst_r12 register_unmapped

# Lane cases, each compared boundary by boundary with the bit-true model, in Verilator and in the
# simulator.
LANE_CASES ?= lane_rates lane_shuffled lane_noise lane_back_to_back lane_reconfig lane_reenable \
	lane_reset lane_lock lane_last_ticket lane_agc_hold lane_lock_edge lane_seed_disable
LANE_SIM_CASES ?= $(LANE_CASES)
KNOWN_FAIL ?=

# Long top-level cases, run by make load outside CI, and the comparison of channel 37 alone and
# at full load.
LOAD_CASES ?= full_load full_load_alone latency_1msym ring_hold
LOAD_NAMES := $(LOAD_CASES:%=%.top-verilator) load_alone.compare

# unit testbenches: every dv/tb/unit/<name>_tb.f
UNIT_LISTS := $(sort $(wildcard dv/tb/unit/*_tb.f))
UNITS := $(patsubst dv/tb/unit/%_tb.f,%,$(UNIT_LISTS))

# Compile the testbench models at -O1: at the default -Os the instrumented top-level testbench
# spends several times as long in the C++ compiler.
VL_MODEL_FLAGS := --timing --assert -Wno-fatal --timescale 1ps/1ps --x-assign unique --x-initial unique
VL_COMPILE := OPT_FAST=-O1
# one-step build, as the performance runs use it
VL_BUILD_FLAGS := --binary $(VL_MODEL_FLAGS) -j $(JOBS) -MAKEFLAGS $(VL_COMPILE)
VL_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Compile through ccache where it is installed, with one cache for this tree and the mutant
# copies, so that a copy recompiles only the files that its fault changes. The copies write
# their sources anew, so the cache must not refuse headers for their recent times.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# The test builds count line and branch points of the design and the cover points, and each run
# leaves its counts beside its result for make coverage. COVERAGE=0 builds without them. Files
# that the exclusions leave out whole get no points in the build.
COVERAGE ?= 1
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_BUILD := $(BUILD)/coverage
COV_CONFIG := $(COV_BUILD)/exclusions.vlt
# The test builds leave the C++ compile to make, under this make's job limit. VL_EXTRA adds
# options to them.
VL_EXTRA ?=
VL_TEST_BASE := --main --exe $(VL_MODEL_FLAGS) $(VL_EXTRA)
ifeq ($(COVERAGE),1)
VL_TEST_FLAGS := $(VL_TEST_BASE) --coverage-line --coverage-user dv/coverage/rb_cov.vlt $(COV_CONFIG)
VL_TEST_DEPS := $(COV_CONFIG)
VL_COV_RUN = +verilator+coverage+file+$(@:.result=.dat)
else
VL_TEST_FLAGS := $(VL_TEST_BASE)
VL_TEST_DEPS :=
VL_COV_RUN =
endif
# A run that stops in a fatal error writes no counts, so the known failures are left out.
COV_TESTS = $(filter-out $(KNOWN_FAIL:%=%.%),$(UNITS:%=%.unit-verilator) \
	$(TOP_CASES:%=%.top-verilator) $(LANE_CASES:%=%.lane-verilator))
# Cover points that no test reaches yet, each under Known issues in KNOWN_ISSUE_DOCS.
COVER_KNOWN ?= rb_tim_chk.c_mb_meet rb_det_chk.c_mb_meet rb_car_chk.c_mb_meet \
	rb_car_chk.c_header_all_seeded rb_fifo_chk.c_full_push_pop

TEST_NAMES := $(UNITS:%=%.unit-verilator) $(UNITS:%=%.unit-sim) \
	$(TOP_CASES:%=%.top-verilator) $(SIM_CASES:%=%.top-sim) \
	$(LANE_CASES:%=%.lane-verilator) $(LANE_SIM_CASES:%=%.lane-sim)

# Documents whose Known issues section lists every entry of KNOWN_FAIL, COVER_KNOWN and MUTANT_KNOWN
KNOWN_ISSUE_DOCS := doc/verification.rst

# steps of make lint and make elab
LINT_TARGETS := lint-rtl lint-tb
ELAB_TARGETS := elab-top

.PHONY: all lint lint-rtl lint-tb test test-runs load load-runs elab elab-top coverage formal formal-runs \
	mutants mutant-proofs tool-versions tools-present clean FORCE

all: lint test elab

include syn/blocks.mk
include tools/tools.mk
include tools/synth.mk
include tools/signoff.mk
-include dv/model/model.mk
-include dv/tests/perf.mk

# A second block brings its rules in a fragment of its own, read here so that it can extend the
# lists above before the targets below take them. The fragment appends its steps to LINT_TARGETS
# and ELAB_TARGETS, its tests to TEST_NAMES and its document to KNOWN_ISSUE_DOCS. Each test is
# named <name>.<kind> and needs a rule for $(RESULTS)/<name>.<kind>.result that writes PASS or
# FAIL (run_test below does), so that make test counts it in its closing line. Its known
# failures join KNOWN_FAIL.
-include dv/ldpc/ldpc.mk

# lint

lint: $(LINT_TARGETS)

lint-rtl:
	@echo "lint: design in Verilator"
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) --top-module rb_top -f $(RTL_LIST) -f $(MACRO_LIST)
	@echo "lint: design in slang"
	$(SLANG) --top rb_top -Wextra -Werror -f $(SLANG_WAIVERS) -f $(RTL_LIST) -f $(MACRO_LIST)

lint-tb:
	@echo "lint: testbench in Verilator"
	$(VERILATOR) --lint-only -Wall --timing --timescale 1ps/1ps $(LINT_WAIVERS) $(TB_LINT_WAIVERS) \
	  --top-module rb_tb -f $(TB_LIST)
	@echo "lint: testbench in slang"
	$(SLANG) --top rb_tb -Wextra -Werror --timescale 1ps/1ps -f $(SLANG_WAIVERS) -f $(TB_SLANG_WAIVERS) \
	  -f $(TB_LIST)
	@echo "lint: lane testbench in Verilator"
	$(VERILATOR) --lint-only -Wall --timing --timescale 1ps/1ps $(LINT_WAIVERS) $(TB_LINT_WAIVERS) \
	  $(LANE_LINT_WAIVERS) --top-module rb_lane_tb -f $(LANE_LIST)
	@echo "lint: lane testbench in slang"
	$(SLANG) --top rb_lane_tb -Wextra -Werror --timescale 1ps/1ps -f $(SLANG_WAIVERS) \
	  -f $(TB_SLANG_WAIVERS) -f $(LANE_LIST)

# design check before synthesis

elab: $(ELAB_TARGETS)

elab-top:
	@echo "elab: whole design"
	$(ELAB_RUN)
	@echo "elab: passed"

# tests

# Write a test's verdict and its seed: PASS needs exit status 0, the testbench's own PASS line
# and the optional further check.
# $(1) test name, $(2) command, $(3) PASS line, $(4) further check
define run_test
	@echo "run $(1)"
	@mkdir -p $(RESULTS)
	@start=$$(date +%s); \
	if timeout $(RUN_TIMEOUT) $(2) > $(RESULTS)/$(1).log 2>&1 \
	    && grep -qE '^PASS $(3)( |$$)' $(RESULTS)/$(1).log $(if $(4),&& $(4)); then \
	  echo PASS > $(RESULTS)/$(1).result; \
	else \
	  echo FAIL > $(RESULTS)/$(1).result; tail -n 8 $(RESULTS)/$(1).log; \
	fi; \
	echo $(SEED) > $(RESULTS)/$(1).seed; \
	echo "$$(cat $(RESULTS)/$(1).result) $(1), $$(( $$(date +%s) - start )) s"
endef

test:
	@rm -rf $(RESULTS)
	@mkdir -p $(RESULTS)
	-@$(MAKE) --no-print-directory -k test-runs
	@passed=0; failed=0; unexpected=0; \
	for test in $(TEST_NAMES); do \
	  name=$${test%.*}; \
	  result=$$(cat $(RESULTS)/$$test.result 2> /dev/null || echo MISSING); \
	  known=0; for entry in $(KNOWN_FAIL); do [ "$$entry" = "$$name" ] && known=1; done; \
	  if [ "$$result" = PASS ]; then \
	    passed=$$((passed + 1)); \
	    [ $$known = 1 ] && echo "note: $$test passes and is listed in KNOWN_FAIL"; \
	  else \
	    failed=$$((failed + 1)); \
	    [ "$$result" = MISSING ] && echo "$$test did not run: its build or case generation failed"; \
	    if [ $$known = 1 ]; then echo "FAIL $$test (known issue)"; \
	    else echo "FAIL $$test"; unexpected=$$((unexpected + 1)); fi; \
	  fi; \
	done; \
	for entry in $(KNOWN_FAIL); do \
	  if ! $(call known_issue,"$$entry"); then \
	    echo "KNOWN_FAIL entry $$entry is not under Known issues in $(KNOWN_ISSUE_DOCS)"; \
	    unexpected=$$((unexpected + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$unexpected -eq 0 ]

test-runs: $(TEST_NAMES:%=$(RESULTS)/%.result)

# Print the Known issues section of each document of $(1), from its heading to the next heading
# or the end of the file.
known_issues_of = awk 'FNR == 1 { if (inside && lines) print held; inside = 0; lines = 0 } \
	/^Known issues$$/ { inside = 1; lines = 0; getline; next } \
	inside && /^(-+|=+|~+|\^+)$$/ { inside = 0; next } \
	inside { if (lines++) print held; held = $$0 } \
	END { if (inside && lines) print held }' $(1)
# $(1) shell word holding a KNOWN_FAIL, COVER_KNOWN or MUTANT_KNOWN entry, which must stand in a
# Known issues section as a whole name, not as part of a longer one
known_issue = $(call known_issues_of,$(KNOWN_ISSUE_DOCS)) | grep -qE \
	"(^|[^[:alnum:]_.])$$(printf '%s' $(1) | sed 's/[.]/\\./g')([^[:alnum:]_.]|[.]([^[:alnum:]_]|$$)|$$)"

# Reasons for a field left out that no top-level case may give: the model's receiver gives an SNR
# estimate and a lock ratio for every burst whose header it accepts, and every expected message
# has its place in the alarm count. A case whose record checker counts one of them fails.
TOP_NEVER_UNPREDICTED := model_gave_no_estimate message_not_modelled model_has_no_payload
empty :=
space := $(empty) $(empty)
# $(1) log
top_fields_check = { grep -E '^ring: [a-z_]+ \(($(subst $(space),|,$(TOP_NEVER_UNPREDICTED)))\) not predicted' $(1); \
	status=$$?; [ $$status -eq 1 ] || { echo "FAIL: a field left out for a reason that no top-level \
	case may give, or the log could not be read" >> $(1); false; }; }

# Build a testbench in Verilator and print the time it took. Verilator skips its own step when
# no source has changed.
# $(1) top module, $(2) file list, $(3) build folder, $(4) program
define verilate
	@echo "build $(1) in Verilator"
	@mkdir -p $(3)
	+@start=$$(date +%s); \
	{ $(VERILATOR) $(VL_TEST_FLAGS) --top-module $(1) -f $(2) --Mdir $(3) -o $(4) \
	  && $(MAKE) --no-print-directory -C $(3) -f V$(1).mk $(VL_COMPILE); } > $(3)/build.log 2>&1 \
	  || { tail -n 20 $(3)/build.log; exit 1; }; \
	echo "built $(1), $$(( $$(date +%s) - start )) s"
endef

# top-level testbench, one Verilator build for every case
$(TB_BIN): $(VL_TEST_DEPS) FORCE
	$(call verilate,rb_tb,$(TB_LIST),$(TB_BUILD),rb_tb)

# Generate a case with the reference model.
$(TOP_CASE_BUILD)/%/expected.txt: $(TOP_CASE_SRC)/%.json $(wildcard dv/model/*.py)
	$(PYTHON) dv/model/rbgen.py $< $(TOP_CASE_BUILD)/$*

$(RESULTS)/%.top-verilator.result: $(TOP_CASE_BUILD)/%/expected.txt $(TB_BIN) FORCE
	$(call run_test,$*.top-verilator,$(TB_BIN) +case=$(TOP_CASE_BUILD)/$* +seed=$(SEED) $(VL_RUN_FLAGS) $(VL_COV_RUN),rb_tb,$(call top_fields_check,$(RESULTS)/$*.top-verilator.log))

$(RESULTS)/%.top-sim.result: $(TOP_CASE_BUILD)/%/expected.txt FORCE
	$(call run_test,$*.top-sim,$(call SIM_RUN,$(TB_LIST),rb_tb,$(SEED)) +case=$(TOP_CASE_BUILD)/$* +seed=$(SEED),rb_tb,$(call top_fields_check,$(RESULTS)/$*.top-sim.log))

# One top-level case alone, failing on a mismatch: make <case>.top-verilator or <case>.top-sim.
%.top-verilator: $(RESULTS)/%.top-verilator.result
	@grep -qx PASS $<

%.top-sim: $(RESULTS)/%.top-sim.result
	@grep -qx PASS $<

# unit testbenches
$(UNIT_BUILD)/%/unit_tb: $(VL_TEST_DEPS) FORCE
	$(call verilate,$*_tb,dv/tb/unit/$*_tb.f,$(UNIT_BUILD)/$*,unit_tb)

$(RESULTS)/%.unit-verilator.result: $(UNIT_BUILD)/%/unit_tb FORCE
	$(call run_test,$*.unit-verilator,$(UNIT_BUILD)/$*/unit_tb +seed=$(SEED) $(VL_RUN_FLAGS) $(VL_COV_RUN),$*)

$(RESULTS)/%.unit-sim.result: FORCE
	$(call run_test,$*.unit-sim,$(call SIM_RUN,dv/tb/unit/$*_tb.f,$*_tb,$(SEED)) +seed=$(SEED),$*)

# Lane testbench: run the case, then compare its boundary files with the bit-true model, whose
# PASS line must be the last of the log.
# $(1) test name, $(2) simulation command, $(3) case folder, $(4) run folder
define run_lane
	@echo "run $(1)"
	@mkdir -p $(RESULTS)
	@rm -rf $(4) && mkdir -p $(4)
	@start=$$(date +%s); \
	if timeout $(RUN_TIMEOUT) $(2) +case=$(3) +out=$(4) > $(RESULTS)/$(1).log 2>&1 \
	    && $(PYTHON) dv/model/lanecmp.py $(3) $(4) >> $(RESULTS)/$(1).log 2>&1 \
	    && tail -n 1 $(RESULTS)/$(1).log | grep -qE '^PASS rb_lane_tb( |$$)'; then \
	  echo PASS > $(RESULTS)/$(1).result; \
	else \
	  echo FAIL > $(RESULTS)/$(1).result; tail -n 12 $(RESULTS)/$(1).log; \
	fi; \
	echo $(SEED) > $(RESULTS)/$(1).seed; \
	echo "$$(cat $(RESULTS)/$(1).result) $(1), $$(( $$(date +%s) - start )) s"
endef

$(LANE_BIN): $(VL_TEST_DEPS) FORCE
	$(call verilate,rb_lane_tb,$(LANE_LIST),$(LANE_BUILD),rb_lane_tb)

$(LANE_CASE_BUILD)/%/lane_params.txt: $(TOP_CASE_SRC)/%.json $(wildcard dv/model/*.py)
	$(PYTHON) dv/model/lanegen.py $< $(LANE_CASE_BUILD)/$*

$(RESULTS)/%.lane-verilator.result: $(LANE_CASE_BUILD)/%/lane_params.txt $(LANE_BIN) FORCE
	$(call run_lane,$*.lane-verilator,$(LANE_BIN) +seed=$(SEED) $(VL_RUN_FLAGS) $(VL_COV_RUN),$(LANE_CASE_BUILD)/$*,$(LANE_CASE_BUILD)/$*/verilator)

$(RESULTS)/%.lane-sim.result: $(LANE_CASE_BUILD)/%/lane_params.txt FORCE
	$(call run_lane,$*.lane-sim,$(call SIM_RUN,$(LANE_LIST),rb_lane_tb,$(SEED)) +seed=$(SEED),$(LANE_CASE_BUILD)/$*,$(LANE_CASE_BUILD)/$*/sim)

# One lane case alone, failing on a mismatch: make <case>.lane-verilator or <case>.lane-sim.
%.lane-verilator: $(RESULTS)/%.lane-verilator.result
	@grep -qx PASS $<

%.lane-sim: $(RESULTS)/%.lane-sim.result
	@grep -qx PASS $<

# long cases and the alone-against-full-load comparison
load:
	@mkdir -p $(RESULTS)
	@rm -f $(LOAD_NAMES:%=$(RESULTS)/%.result)
	-@$(MAKE) --no-print-directory -k load-runs
	@failed=0; unexpected=0; \
	for test in $(LOAD_NAMES); do \
	  name=$${test%.*}; \
	  result=$$(cat $(RESULTS)/$$test.result 2> /dev/null || echo MISSING); \
	  known=0; for entry in $(KNOWN_FAIL); do [ "$$entry" = "$$name" ] && known=1; done; \
	  if [ "$$result" != PASS ]; then \
	    failed=$$((failed + 1)); \
	    if [ $$known = 1 ]; then echo "FAIL $$test (known issue)"; \
	    else echo "FAIL $$test"; unexpected=$$((unexpected + 1)); fi; \
	  fi; \
	done; \
	echo "$$failed of $(words $(LOAD_NAMES)) load tests failed"; \
	[ $$unexpected -eq 0 ]

load-runs: RUN_TIMEOUT = $(LOAD_TIMEOUT)
load-runs: $(LOAD_NAMES:%=$(RESULTS)/%.result)

# Channel 37 must give the same records, every field but the record sequence number, alone and
# in the full-load case.
$(RESULTS)/load_alone.compare.result: $(RESULTS)/full_load.top-verilator.result \
	  $(RESULTS)/full_load_alone.top-verilator.result
	@echo "run load_alone.compare"
	@if grep -q PASS $(RESULTS)/full_load.top-verilator.result \
	    && grep -q PASS $(RESULTS)/full_load_alone.top-verilator.result \
	    && [ -s $(TOP_CASE_BUILD)/full_load/records_ch37.txt ] \
	    && diff $(TOP_CASE_BUILD)/full_load/records_ch37.txt $(TOP_CASE_BUILD)/full_load_alone/records_ch37.txt \
	       > $(RESULTS)/load_alone.compare.log 2>&1; then \
	  echo PASS > $@; else echo FAIL > $@; fi
	@echo "$$(cat $@) load_alone.compare"

$(COV_CONFIG): $(COV_EXCLUSIONS) scripts/coverage.py
	@mkdir -p $(COV_BUILD)
	$(PYTHON) scripts/coverage.py --exclusions $(COV_EXCLUSIONS) --write-config $@

# Merge the counts that the last make test left and report them by unit. It fails below 90% of
# the design's lines or branches, or on a missed cover point outside COVER_KNOWN.
coverage:
	@echo "coverage: line, branch and cover points of the last make test"
	@echo "coverage: leaves out the known failures $(KNOWN_FAIL)"
	@for entry in $(COVER_KNOWN); do \
	  if ! $(call known_issue,"$$entry"); then \
	    echo "COVER_KNOWN entry $$entry is not under Known issues in $(KNOWN_ISSUE_DOCS)"; exit 1; \
	  fi; \
	done
	$(PYTHON) scripts/coverage.py --data $(RESULTS) --tests "$(COV_TESTS)" \
	  --exclusions $(COV_EXCLUSIONS) --out $(COV_BUILD) --known-covers "$(COVER_KNOWN)" \
	  --plan doc/verification.rst

# Prove the decoder scheduler and the records unit at small sizes, and reach their cover points.
FORMAL_BUILD := $(BUILD)/formal
# The scheduler's prove and bound tasks took 684 s and 710 s side by side at a load of about 17.
FORMAL_TIMEOUT ?= 1800
FORMAL_JOBS ?= 4

# Each proof runs as one sby task, FORMAL_JOBS at a time. Only a PASS counts: a failed,
# undecided or crashed task, or one past FORMAL_TIMEOUT, fails the target. The task's mode and
# any bounded depth are printed with its result and time.
FORMAL_TASKS ?= rb_dec_sched:prove rb_dec_sched:bound rb_dec_sched:cover \
	rb_dec_sched:reach rb_rec:prove rb_rec:cover
FORMAL_NAMES := $(subst :,-,$(FORMAL_TASKS))

formal:
	@rm -rf $(FORMAL_BUILD)/*.result
	@mkdir -p $(FORMAL_BUILD)
	@echo "formal: $(words $(FORMAL_NAMES)) tasks, $(FORMAL_JOBS) at a time"
	-@$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) formal-runs
	@echo "formal: summary"
	@status=0; \
	for name in $(FORMAL_NAMES); do \
	  if [ -f $(FORMAL_BUILD)/$$name.result ]; then \
	    echo "  $$(cat $(FORMAL_BUILD)/$$name.result)"; \
	  else \
	    echo "  FAIL $$name (no result)"; \
	  fi; \
	  grep -q '^PASS' $(FORMAL_BUILD)/$$name.result 2>/dev/null || status=1; \
	done; \
	exit $$status

formal-runs: $(FORMAL_NAMES:%=$(FORMAL_BUILD)/%.result)

$(FORMAL_BUILD)/%.result: FORCE
	@proof=$(firstword $(subst -, ,$*)); task=$(lastword $(subst -, ,$*)); \
	mode=$$(sed -n "s/^$$task: mode //p" formal/$$proof.sby); \
	depth=$$(sed -n "s/^$$task: depth //p" formal/$$proof.sby); \
	desc="$$proof $$task ($$mode$${depth:+, depth $$depth})"; \
	echo "formal: start $$desc"; \
	log=$(abspath $(FORMAL_BUILD))/$*.log; start=$$(date +%s); \
	( cd formal && timeout $(FORMAL_TIMEOUT) sby -f -d $(abspath $(FORMAL_BUILD))/$* \
	  $$proof.sby $$task ) > $$log 2>&1; \
	secs=$$(( $$(date +%s) - start )); \
	if grep -q "DONE (PASS, rc=0)" $$log; then \
	  echo "PASS $$desc, $$secs s" > $@; \
	else \
	  echo "FAIL $$desc, $$secs s" > $@; grep -v "Treating undriven" $$log | tail -n 15; \
	fi; \
	cat $@

# Apply each deliberate test bug of the mutant table to a copy and run its test there, or prove
# the copy equal to the design. A build error, a crash or a time-out is no kill and fails the run.
MUTANT_UNITS ?= all
MUTANT_ROWS ?= all
MUTANT_JOBS ?= 2
# compiler jobs of each copy, which recompiles only the few files that its fault changes
MUTANT_BUILD_JOBS ?= 2
# lane rows of kind lane-sim run in the simulator, from unknown values
MUTANT_SIM_LANE = $(call SIM_RUN,$(LANE_LIST),rb_lane_tb,1)
# Survivors that still wait for a new test, each under Known issues in KNOWN_ISSUE_DOCS.
MUTANT_KNOWN ?=

mutants:
	$(PYTHON) scripts/mutants.py run --units $(MUTANT_UNITS) --rows $(MUTANT_ROWS) --jobs $(MUTANT_JOBS) \
	  --build-jobs $(MUTANT_BUILD_JOBS) --known "$(MUTANT_KNOWN)" --issues "$(KNOWN_ISSUE_DOCS)" \
	  --sim-lane "$(MUTANT_SIM_LANE)"

# the equivalence proofs of the mutant table alone
mutant-proofs:
	$(PYTHON) scripts/mutants.py run --kinds proof --jobs $(MUTANT_JOBS) --known "$(MUTANT_KNOWN)" \
	  --issues "$(KNOWN_ISSUE_DOCS)"

tool-versions:
	@for tool in $(TOOL_VERSIONS); do $$tool --version; done

tools-present:
	@for tool in $(VERILATOR) verilator_coverage $(SLANG) $(SIM_TOOL) $(ELAB_TOOL) $(PYTHON) sby bitwuzla \
	    git; do \
	  command -v $$tool > /dev/null || { echo "$$tool is not installed"; exit 1; }; \
	done
	@echo "tools present"

clean:
	rm -rf $(BUILD)/rb_tb $(BUILD)/unit $(BUILD)/test $(BUILD)/cases $(BUILD)/rb_lane_tb $(BUILD)/lane

FORCE:
