# Receiver performance runs, outside CI. Run them with -j 4: each case is one simulation. On eight
# cores a 4 Msym/s error-rate point takes about 9 minutes, the 1 Msym/s points and the idle case
# about 30. The four frequency cases take about 11 minutes on four cores.
#
# SEED sets the testbench seed and, from 2 on, a new draw of every case's bursts and noise. Each
# seed keeps its cases and logs in a folder of its own.

PERF_BUILD := build/perf
PERF_RUN := $(PERF_BUILD)/seed$(SEED)
PERF_SPECS := $(PERF_RUN)/specs
PERF_CASES := $(PERF_RUN)/cases
PERF_LOGS := $(PERF_RUN)/test
PERF_TB := $(PERF_BUILD)/tb/rb_tb
PERF_PROBE_TB := $(PERF_BUILD)/probe/rb_tb
PERF_TIMEOUT ?= 7200
PERF_SCRIPT := dv/model/perf.py
PERF_CASE_SCRIPT := dv/model/perfcase.py
PERF_MODEL := $(filter-out $(PERF_SCRIPT),$(wildcard dv/model/*.py))
PERF_SOURCES := $(wildcard rtl/*.f rtl/*.v rtl/*/*.v rtl/*/*.vh dv/tb/*.f dv/tb/*.sv dv/sva/*.f dv/sva/*.sv)

# Floating-point receiver's Eb/N0 at 1% message error rate, from the specification's Receiver
# parameters, Baselines.
MER_BASELINE_DB ?= 3.50

PERF_MER_4M := perf_mer_4m_350 perf_mer_4m_380 perf_mer_4m_410 perf_mer_4m_440
PERF_MER_1M := perf_mer_1m_380 perf_mer_1m_440
PERF_DETECT := perf_detect_4m perf_detect_mixed
PERF_FREQ := perf_freq_a perf_freq_b perf_freq_c perf_freq_d
PERF_SNR := perf_snr_04 perf_snr_07 perf_snr_10 perf_snr_13 perf_snr_16 perf_snr_clean

# SNR field of a noiseless burst, from the specification's Receiver parameters, SNR estimate.
SNR_SATURATION ?= 0x1400

# Every target fails on a testbench error other than the DETECTED reads of final.txt and the
# failed record checks of the fields listed here. perf-snr expects SNR fields outside their
# per-record range: that range is the specification's 0.125 dB around the floating-point
# estimates, but the tolerance holds only against the block's own matched-filter outputs, which
# differ from the receiver's in noise. The target therefore takes the mean difference alone.
SNR_ALLOW := --allow snr

.PHONY: perf perf-mer perf-mer-1m perf-detect perf-freq perf-snr perf-false perf-jitter perf-idle

perf: perf-mer perf-detect perf-freq perf-snr perf-false perf-jitter perf-idle

# Build the testbenches without and with the loop probe. A change of the design or the
# testbench rebuilds them and runs every case again.
$(PERF_TB): $(PERF_SOURCES)
	@echo "build rb_tb for the performance runs"
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_BUILD_FLAGS) --top-module rb_tb -f $(TB_LIST) --Mdir $(@D) -o rb_tb \
	  > $(@D)/build.log 2>&1 || { tail -n 20 $(@D)/build.log; exit 1; }

$(PERF_PROBE_TB): $(PERF_SOURCES)
	@echo "build rb_tb with the loop probe"
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_BUILD_FLAGS) --top-module rb_tb -f $(TB_LIST) dv/sva/rb_probe.sv \
	  --Mdir $(@D) -o rb_tb > $(@D)/build.log 2>&1 || { tail -n 20 $(@D)/build.log; exit 1; }

# Write the case description of the run seed, generate the case, then its final register reads
# of the detection counts.
$(PERF_SPECS)/%.json: $(TOP_CASE_SRC)/%.json $(PERF_CASE_SCRIPT)
	$(PYTHON) $(PERF_CASE_SCRIPT) seed --seed $(SEED) $< $@

$(PERF_CASES)/%/expected.txt: $(PERF_SPECS)/%.json $(PERF_MODEL)
	$(PYTHON) dv/model/rbgen.py $< $(PERF_CASES)/$*

$(PERF_CASES)/%/final.txt: $(PERF_CASES)/%/expected.txt $(PERF_CASE_SCRIPT)
	$(PYTHON) $(PERF_CASE_SCRIPT) reads $(@D)

# Run a case to its log. A new testbench build or new case files run it again. The testbench's
# verdict is not used: perf.py reads the figures and the errors from the log, and a log without
# the testbench's closing lines fails its figure.
# $(1) testbench, $(2) case
define perf_case
	@echo "run $(2) (seed $(SEED))"
	@mkdir -p $(@D) $(PERF_LOGS)/$(2).probe
	@timeout $(PERF_TIMEOUT) stdbuf -oL $(1) +case=$(PERF_CASES)/$(2) +seed=$(SEED) +max_errors=1000000 \
	  +probe=$(PERF_LOGS)/$(2).probe $(VL_RUN_FLAGS) > $@.part 2>&1; echo "exit $$?" >> $@.part
	@mv $@.part $@
	@echo "done $(2)"
endef

$(PERF_LOGS)/perf_jitter.log: $(PERF_PROBE_TB) $(PERF_CASES)/perf_jitter/expected.txt \
	  $(PERF_CASES)/perf_jitter/final.txt
	$(call perf_case,$(PERF_PROBE_TB),perf_jitter)

$(PERF_LOGS)/%.log: $(PERF_TB) $(PERF_CASES)/%/expected.txt $(PERF_CASES)/%/final.txt
	$(call perf_case,$(PERF_TB),$*)

perf-mer: $(PERF_MER_4M:%=$(PERF_LOGS)/%.log)
	$(PYTHON) $(PERF_SCRIPT) mer --baseline $(MER_BASELINE_DB) --target 0.7 \
	  $(foreach c,$(PERF_MER_4M),$(PERF_SPECS)/$(c).json $(PERF_CASES)/$(c) $(PERF_LOGS)/$(c).log)

perf-mer-1m: $(PERF_MER_1M:%=$(PERF_LOGS)/%.log)
	$(PYTHON) $(PERF_SCRIPT) mer --baseline $(MER_BASELINE_DB) --target 0.7 \
	  $(foreach c,$(PERF_MER_1M),$(PERF_SPECS)/$(c).json $(PERF_CASES)/$(c) $(PERF_LOGS)/$(c).log)

perf-detect: $(PERF_DETECT:%=$(PERF_LOGS)/%.log)
	$(PYTHON) $(PERF_SCRIPT) detect --target 99 \
	  $(foreach c,$(PERF_DETECT),$(PERF_CASES)/$(c) $(PERF_LOGS)/$(c).log)

# Compare the coarse frequency of the dumped channel's records with the floating-point receiver's
# on the same samples. The RTL's rms error may exceed the receiver's by at most 25%.
perf-freq: $(PERF_FREQ:%=$(PERF_LOGS)/%.log)
	$(PYTHON) $(PERF_SCRIPT) freq --margin 25 \
	  $(foreach c,$(PERF_FREQ),$(PERF_CASES)/$(c) $(PERF_LOGS)/$(c).log)

# Compare the SNR field of every burst with the floating-point estimate on the same samples, and
# with the true Es/N0. The mean difference must be within 0.5 dB at every point, and every
# noiseless burst must read the saturation value.
perf-snr: $(PERF_SNR:%=$(PERF_LOGS)/%.log)
	$(PYTHON) $(PERF_SCRIPT) snr --target 0.5 --saturation $(SNR_SATURATION) $(SNR_ALLOW) \
	  $(foreach c,$(PERF_SNR),$(PERF_SPECS)/$(c).json $(PERF_CASES)/$(c) $(PERF_LOGS)/$(c).log)

perf-false: $(PERF_LOGS)/perf_false.log
	$(PYTHON) $(PERF_SCRIPT) false --target 2 --span 64 $(PERF_CASES)/perf_false $(PERF_LOGS)/perf_false.log

perf-jitter: $(PERF_LOGS)/perf_jitter.log
	$(PYTHON) $(PERF_SCRIPT) jitter --margin 25 $(PERF_CASES)/perf_jitter \
	  $(PERF_LOGS)/perf_jitter.log $(PERF_LOGS)/perf_jitter.probe

perf-idle: $(PERF_LOGS)/perf_idle.log
	$(PYTHON) $(PERF_SCRIPT) idle $(PERF_CASES)/perf_idle $(PERF_LOGS)/perf_idle.log
