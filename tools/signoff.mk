# Sign-off targets
#
# eqcheck: each routed block of PNR_BLOCKS proved equal to its RTL.
# gate-reset: the synthesized design, started from unknown state, leaves reset with every
# control output known.
# gate-top: the synthesized design runs one top-level case.

EQ_TOOL ?= eqcheck
EQ_BUILD ?= build/eq
EQ_THREADS ?= $(SYN_THREADS)
EQ_TIMEOUT ?= 3000
# routed (the final netlist of the flow) or synth (the block's synthesized netlist)
EQ_NETLIST ?= routed

GATE_BUILD ?= build/gate
GATE_NETLIST ?= $(SYN_BUILD)/$(SYN_TOP)/$(SYN_TOP).v
GATE_CASE ?= one_burst_r12
GATE_TIMEOUT ?= 14400
GATE_THREADS ?= 2
GATE_CELLS := $(sort $(wildcard $(SYN_PLATFORM)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)) \
	$(SYN_PLATFORM)/verilog/stdcell/empty.v

# Cell models run without their specify blocks, so the netlist runs in zero delay from X
GATE_SIM = $(SIM_TOOL) sim --timescale 1ps/1ps -nospecify --threads $(GATE_THREADS) \
	--stop-after-errors 20 +incdir+rtl/include $(abspath $(GATE_NETLIST)) $(GATE_CELLS)

EQ_ROUTED = $(SYN_BUILD)/$(1)/flow/results/asap7/$(1)/base/6_final.v
EQ_SYNTH = $(SYN_BUILD)/$(1)/$(1).v

.PHONY: signoff eqcheck gate-reset gate-top $(PNR_BLOCKS:%=eqcheck-%)

signoff: eqcheck gate-reset gate-top

eqcheck: $(PNR_BLOCKS:%=eqcheck-%)

$(PNR_BLOCKS:%=eqcheck-%): eqcheck-%:
	@SYN_LIB_FILES="$(SYN_LIB_FILES)" SYN_LIST=$(SYN_LIST) EQ_THREADS=$(EQ_THREADS) \
	  SYN_PARAMS="$(SYN_PARAMS_$*)" \
	  EQ_TIMEOUT=$(EQ_TIMEOUT) tools/eqcheck_block.sh $* \
	  $(if $(filter synth,$(EQ_NETLIST)),$(call EQ_SYNTH,$*),$(call EQ_ROUTED,$*)) \
	  $(SYN_BUILD)/$*/stages $(EQ_BUILD)/$*-$(EQ_NETLIST)

gate-reset:
	@echo "gate-reset: $(GATE_NETLIST) from unknown state"
	@test -f $(GATE_NETLIST) || { echo "gate-reset: no netlist, run make synth"; exit 1; }
	@mkdir -p $(GATE_BUILD)
	@timeout $(GATE_TIMEOUT) $(GATE_SIM) -f dv/tb/gate/rb_gate_reset_tb.f --top rb_gate_reset_tb \
	  --seed $(SEED) > $(GATE_BUILD)/reset.log 2>&1; status=$$?; \
	grep "rb_gate_reset_tb" $(GATE_BUILD)/reset.log; \
	if [ $$status -eq 0 ] && grep -q "^PASS rb_gate_reset_tb" $(GATE_BUILD)/reset.log; then \
	  echo "PASS gate-reset"; else tail -n 8 $(GATE_BUILD)/reset.log; echo "FAIL gate-reset"; exit 1; fi

gate-top: $(TOP_CASE_BUILD)/$(GATE_CASE)/expected.txt
	@echo "gate-top: $(GATE_NETLIST) with case $(GATE_CASE)"
	@test -f $(GATE_NETLIST) || { echo "gate-top: no netlist, run make synth"; exit 1; }
	@mkdir -p $(GATE_BUILD)
	@start=$$(date +%s); \
	timeout $(GATE_TIMEOUT) $(GATE_SIM) -f dv/tb/gate/rb_gate_tb.f --top rb_tb --seed $(SEED) \
	  +case=$(TOP_CASE_BUILD)/$(GATE_CASE) +seed=$(SEED) > $(GATE_BUILD)/$(GATE_CASE).log 2>&1; \
	status=$$?; echo "gate-top: exit $$status after $$(( $$(date +%s) - start )) s"; \
	if [ $$status -eq 0 ] && grep -qE "^PASS rb_tb( |$$)" $(GATE_BUILD)/$(GATE_CASE).log; then \
	  echo "PASS gate-top $(GATE_CASE)"; \
	else tail -n 8 $(GATE_BUILD)/$(GATE_CASE).log; echo "FAIL gate-top $(GATE_CASE)"; exit 1; fi
