# LDPC pool performance runs, outside CI but for the cores case. Each case is one simulation, so
# run them with -j 4. SEED sets the testbench seed and the noise of the error-rate cases, and each
# seed keeps its cases and logs in a folder of its own.

LDPC_PERF_BUILD := $(BUILD)/ldpc-perf
LDPC_PERF_TB_LIST := dv/ldpc/tb/rb_ldpc_perf_tb.f
LDPC_PERF_BIN := $(LDPC_PERF_BUILD)/tb/rb_ldpc_tb
LDPC_PERF_CASES := $(LDPC_PERF_BUILD)/seed$(SEED)/cases
LDPC_PERF_LOGS := $(LDPC_PERF_BUILD)/seed$(SEED)/logs
LDPC_PERF := $(PYTHON) dv/ldpc/model/perf.py
LDPC_PERF_TIMEOUT ?= 3600
LDPC_PERF_SOURCES := $(wildcard rtl/*.f rtl/*.v rtl/include/*.vh rtl/ldpc/*.v rtl/ldpc/*.vh rtl/ldpc/*.f rtl/common/*.v \
	dv/ldpc/tb/*.sv dv/ldpc/tb/*.f dv/ldpc/sva/*.sv dv/ldpc/sva/*.f)
LDPC_PERF_MODEL := $(filter-out dv/ldpc/model/perf.py,$(wildcard dv/ldpc/model/*.py)) \
	$(wildcard $(LDPC_CASE_SRC)/codes/*)

# A header every 4 us carries 2,048 coded bits at 512 Mbit/s. Lone codewords get 20 us each.
LDPC_PERF_LOAD_PS := 4000000
LDPC_PERF_LONE_PS := 20000000

# Reference codes with their offsets and error-rate grids. The grids hold the 1% crossings of the
# floating-point and bit-true decoders in the model's error-rate baseline.
LDPC_PERF_CODES := r12_n2048 r34_n2048
LDPC_PERF_OFFSET_r12_n2048 := 2
LDPC_PERF_OFFSET_r34_n2048 := 1
LDPC_PERF_EBN0_r12_n2048 := 2.5
LDPC_PERF_EBN0_r34_n2048 := 3.5
LDPC_PERF_GRID_r12_n2048 := 1.8 1.9 2.0 2.1 2.2
LDPC_PERF_GRID_r34_n2048 := 2.8 2.9 3.0 3.1 3.2
LDPC_PERF_FRAMES ?= 2000
LDPC_PERF_PACKETS ?= 500

ldpc_perf_offset = $(LDPC_PERF_OFFSET_$(firstword $(subst -, ,$(1))))
ldpc_perf_code = $(firstword $(subst -, ,$(1)))
LDPC_PERF_FER_CASES := $(foreach c,$(LDPC_PERF_CODES),$(foreach e,$(LDPC_PERF_GRID_$(c)),$(c)-fer-$(e)))

.PHONY: ldpc-perf-load ldpc-perf-sat ldpc-perf-fer ldpc-perf-lint

lint: ldpc-perf-lint

ldpc-perf-lint:
	@echo "lint: LDPC pool testbench with the performance monitor in Verilator"
	$(VERILATOR) --lint-only -Wall --timing --timescale 1ps/1ps $(LDPC_LINT_WAIVERS) $(TB_LINT_WAIVERS) \
	  $(LDPC_TB_LINT_WAIVERS) --top-module rb_ldpc_tb -f $(LDPC_PERF_TB_LIST)
	@echo "lint: LDPC pool testbench with the performance monitor in slang"
	$(SLANG) --top rb_ldpc_tb -Wextra -Werror --timescale 1ps/1ps -f $(SLANG_WAIVERS) \
	  -f $(TB_SLANG_WAIVERS) -f $(LDPC_PERF_TB_LIST)

# pool testbench with the performance monitor, without coverage
$(LDPC_PERF_BIN): $(LDPC_PERF_SOURCES)
	@echo "build rb_ldpc_tb with the performance monitor"
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_BUILD_FLAGS) --top-module rb_ldpc_tb -f $(LDPC_PERF_TB_LIST) --Mdir $(@D) -o rb_ldpc_tb \
	  > $(@D)/build.log 2>&1 || { tail -n 20 $(@D)/build.log; exit 1; }

# cases
$(LDPC_PERF_CASES)/%-load/perf.json: $(LDPC_PERF_MODEL)
	@mkdir -p $(LDPC_PERF_CASES)
	$(LDPC_PERF) load-case --out $(@D) --code $* --packets $(LDPC_PERF_PACKETS) \
	  --offset $(LDPC_PERF_OFFSET_$*) --ebn0 $(LDPC_PERF_EBN0_$*) > $(@D).log 2>&1 \
	  || { tail -n 5 $(@D).log; exit 1; }
	@tail -n 1 $(@D).log

$(LDPC_PERF_CASES)/%-iter/perf.json: $(LDPC_PERF_MODEL)
	@mkdir -p $(LDPC_PERF_CASES)
	$(LDPC_PERF) iter-case --out $(@D) --code $* --packets 4 --offset $(LDPC_PERF_OFFSET_$*) \
	  --ebn0 $(LDPC_PERF_EBN0_$*) > $(@D).log 2>&1 || { tail -n 5 $(@D).log; exit 1; }

$(LDPC_PERF_CASES)/%/perf.json: $(LDPC_PERF_MODEL)
	@mkdir -p $(LDPC_PERF_CASES)
	$(LDPC_PERF) fer-case --out $(@D) --code $(call ldpc_perf_code,$*) \
	  --ebn0 $(lastword $(subst -, ,$*)) --offset $(call ldpc_perf_offset,$*) \
	  --frames $(LDPC_PERF_FRAMES) --seed $(SEED) > $(@D).log 2>&1 \
	  || { tail -n 5 $(@D).log; exit 1; }
	@head -n 1 $(@D).log

# Run a case to its log: $(1) case, $(2) plusargs. perf.py reads the figures and needs the
# testbench's PASS line, so that every output beat was checked against the model.
define ldpc_perf_run
	@echo "run $(1) $(2)"
	@mkdir -p $(@D)
	@timeout $(LDPC_PERF_TIMEOUT) $(LDPC_PERF_BIN) +case=$(LDPC_PERF_CASES)/$(1) +seed=$(SEED) \
	  +perf $(2) $(VL_RUN_FLAGS) > $@.part 2>&1; echo "exit $$?" >> $@.part
	@mv $@.part $@
	@grep -E "^(PASS|FAIL|ERROR)" $@ | head -n 3
endef

$(LDPC_PERF_LOGS)/%-load.log: $(LDPC_PERF_BIN) $(LDPC_PERF_CASES)/%-load/perf.json
	$(call ldpc_perf_run,$*-load,+schedule_ps=$(LDPC_PERF_LOAD_PS))

$(LDPC_PERF_LOGS)/%-sat.log: $(LDPC_PERF_BIN) $(LDPC_PERF_CASES)/%-load/perf.json
	$(call ldpc_perf_run,$*-load,)

$(LDPC_PERF_LOGS)/%-iter.log: $(LDPC_PERF_BIN) $(LDPC_PERF_CASES)/%-iter/perf.json
	$(call ldpc_perf_run,$*-iter,+schedule_ps=$(LDPC_PERF_LONE_PS))

$(LDPC_PERF_LOGS)/%-fer.log: $(LDPC_PERF_BIN) $(LDPC_PERF_CASES)/%/perf.json
	$(call ldpc_perf_run,$*,+perf_data)

# throughput and latency at 512 Mbit/s, with clocks per iteration from lone codewords at limits
# 10 and 5
LDPC_PERF_ITER_LOGS := $(LDPC_PERF_CODES:%=$(LDPC_PERF_LOGS)/%-iter.log)

ldpc-perf-load: $(LDPC_PERF_CODES:%=$(LDPC_PERF_LOGS)/%-load.log) $(LDPC_PERF_ITER_LOGS)
	$(LDPC_PERF) load $(foreach c,$(LDPC_PERF_CODES),$(LDPC_PERF_CASES)/$(c)-load $(LDPC_PERF_LOGS)/$(c)-load.log)
	$(LDPC_PERF) iter $(foreach c,$(LDPC_PERF_CODES),$(LDPC_PERF_CASES)/$(c)-iter $(LDPC_PERF_LOGS)/$(c)-iter.log)

# rate at saturation
ldpc-perf-sat: $(LDPC_PERF_CODES:%=$(LDPC_PERF_LOGS)/%-sat.log) $(LDPC_PERF_ITER_LOGS)
	$(LDPC_PERF) iter $(foreach c,$(LDPC_PERF_CODES),$(LDPC_PERF_CASES)/$(c)-iter $(LDPC_PERF_LOGS)/$(c)-iter.log)
	$(LDPC_PERF) sat $(foreach c,$(LDPC_PERF_CODES),$(LDPC_PERF_CASES)/$(c)-load $(LDPC_PERF_LOGS)/$(c)-sat.log)

# frame error rate against the floating-point decoder, one code at a time
ldpc-perf-fer: $(LDPC_PERF_FER_CASES:%=$(LDPC_PERF_LOGS)/%-fer.log)
	@failed=0; for code in $(LDPC_PERF_CODES); do \
	  $(LDPC_PERF) fer $(foreach c,$(LDPC_PERF_FER_CASES),$$( [ $(call ldpc_perf_code,$(c)) = $$code ] \
	    && echo $(LDPC_PERF_CASES)/$(c) $(LDPC_PERF_LOGS)/$(c)-fer.log)) || failed=1; \
	done; [ $$failed = 0 ]

# One codeword repeated alone and at full load, decoded by both cores to the model's bits, in
# Verilator and in the simulator. Each test runs the case twice, then checks both logs.
LDPC_PERF_CORES_CASE := $(LDPC_PERF_BUILD)/cores/ldpc_perf_cores
TEST_NAMES += ldpc_perf_cores.ldpc-perf ldpc_perf_cores.ldpc-perf-sim

$(LDPC_PERF_CORES_CASE)/perf.json: $(LDPC_PERF_MODEL)
	@mkdir -p $(dir $(@D))
	@$(LDPC_PERF) cores-case --out $(@D) --code r12_n2048 --packets 16 --ebn0 2.0 \
	  > $(@D).log 2>&1 || { tail -n 5 $(@D).log; exit 1; }

# $(1) test, $(2) testbench command
ldpc_perf_cores_run = sh -c '$(2) +case=$(LDPC_PERF_CORES_CASE) +seed=$(SEED) +perf \
	  +schedule_ps=$(LDPC_PERF_LONE_PS) > $(RESULTS)/$(1).alone.log 2>&1; \
	  $(2) +case=$(LDPC_PERF_CORES_CASE) +seed=$(SEED) +perf > $(RESULTS)/$(1).load.log 2>&1; \
	  $(LDPC_PERF) cores $(LDPC_PERF_CORES_CASE) $(RESULTS)/$(1).alone.log \
	  $(LDPC_PERF_CORES_CASE) $(RESULTS)/$(1).load.log'

$(RESULTS)/ldpc_perf_cores.ldpc-perf.result: $(LDPC_PERF_CORES_CASE)/perf.json $(LDPC_PERF_BIN) FORCE
	$(call run_test,ldpc_perf_cores.ldpc-perf,$(call ldpc_perf_cores_run,ldpc_perf_cores.ldpc-perf,$(LDPC_PERF_BIN) $(VL_RUN_FLAGS)),ldpc_perf)

$(RESULTS)/ldpc_perf_cores.ldpc-perf-sim.result: $(LDPC_PERF_CORES_CASE)/perf.json FORCE
	$(call run_test,ldpc_perf_cores.ldpc-perf-sim,$(call ldpc_perf_cores_run,ldpc_perf_cores.ldpc-perf-sim,$(call SIM_RUN,$(LDPC_PERF_TB_LIST),rb_ldpc_tb,$(SEED))),ldpc_perf)

ldpc_perf_cores.ldpc-perf: $(RESULTS)/ldpc_perf_cores.ldpc-perf.result
	@grep -qx PASS $<

ldpc_perf_cores.ldpc-perf-sim: $(RESULTS)/ldpc_perf_cores.ldpc-perf-sim.result
	@grep -qx PASS $<
