# Synthesis and layout targets
#
# synth: the full design, synthesized and timed at the slow corner.
# synth-blocks: each block of SYN_BLOCKS synthesized alone, and the census of cells by block.
# pnr: each block of PNR_BLOCKS, synthesized alone and laid out by the stock flow.
# ldpc-synth: the LDPC decoder pool, synthesized and timed whole, with its cells by unit.

SYN_TOOL ?= gatesyn
PNR_TOOL ?= laypnr
SYN_THREADS ?= 4
SYN_TIMEOUT ?= 1800
PNR_TIMEOUT ?= 3600

SYN_TOP ?= rb_top
SYN_LIST ?= rtl/rb_top.f
SYN_SDC ?= syn/rb_top.sdc
SYN_BUILD ?= build/syn
SYN_BLOCKS ?= rb_ing rb_tim rb_det rb_car rb_hdr rb_sbuf rb_dec rb_par rb_rec rb_reg
PNR_BLOCKS ?= $(SYN_BLOCKS)
PNR_CONFIG ?= syn/config.mk

FLOW_HOME ?= /opt/orfs/flow
SYN_PLATFORM := $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR := $(SYN_PLATFORM)/lib/NLDM
SYN_MACROS ?= fakeram7_2048x39 fakeram7_256x32 fakeregfile_64x64 fakeregfile_32x46

# Slow corner cells first, then the macros, because the first library sets the time unit
SYN_CELL_LIBS := $(addprefix $(SYN_LIB_DIR)/, \
	asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_LIB_FILES := $(SYN_CELL_LIBS) $(SYN_MACROS:%=$(SYN_LIB_DIR)/%.lib)
SYN_LEF_FILES := $(SYN_PLATFORM)/lef/asap7_tech_1x_201209.lef \
	$(SYN_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
	$(SYN_MACROS:%=$(SYN_PLATFORM)/lef/%.lef)
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYN_ENV = TMPDIR=/tmp SYN_THREADS=$(SYN_THREADS) SYN_LIB_FILES="$(SYN_LIB_FILES)" \
	SYN_LEF_FILES="$(SYN_LEF_FILES)" SYN_DONT_USE="$(SYN_DONT_USE)"

# $(call SYN_BUILD_RUN,top,output folder[,file list,constraints]), with the top's parameters from
# SYN_PARAMS_<top>, and its cells grouped by module where SYN_UNITS_<top> is set
SYN_BUILD_RUN = mkdir -p $(2) && \
	$(SYN_ENV) SYN_PARAMS="$(SYN_PARAMS_$(1))" SYN_UNITS="$(SYN_UNITS_$(1))" timeout $(SYN_TIMEOUT) $(SYN_TOOL) tools/synth.tcl $(1) \
	$(or $(3),$(SYN_LIST)) $(or $(4),$(SYN_SDC)) $(2) \
	> $(2)/synth.log 2>&1 || { tail -20 $(2)/synth.log; exit 1; }

# $(call SYN_TIME_RUN,top,output folder[,constraints])
SYN_TIME_RUN = $(SYN_ENV) SYN_TOP=$(1) SYN_NETLIST=$(2)/$(1).v SYN_SDC=$(or $(3),$(SYN_SDC)) SYN_OUT_DIR=$(2) \
	SYN_RC_TCL=$(SYN_PLATFORM)/setRC.tcl \
	timeout $(SYN_TIMEOUT) $(PNR_TOOL) -threads $(SYN_THREADS) -exit tools/synth_timing.tcl \
	> $(2)/timing.log 2>&1 || { tail -20 $(2)/timing.log; exit 1; }

# $(call PNR_CORNERS_RUN,block): worst setup and hold slack of the routed block at each corner,
# and a failure where a signal net has no wire
PNR_WC_LIBS := $(SYN_LIB_FILES)
PNR_BC_LIBS := $(subst _SS_,_FF_,$(SYN_LIB_FILES))
PNR_CORNERS_RUN = PNR_RESULTS=$(SYN_BUILD)/$(1)/flow/results/asap7/$(1)/base \
	PNR_WC_LIBS="$(PNR_WC_LIBS)" PNR_BC_LIBS="$(PNR_BC_LIBS)" \
	timeout $(SYN_TIMEOUT) $(PNR_TOOL) -threads $(SYN_THREADS) -exit tools/pnr_corners.tcl \
	> $(SYN_BUILD)/$(1)/flow/corners.log 2>&1 || { tail -20 $(SYN_BUILD)/$(1)/flow/corners.log; exit 1; }; \
	grep -E "^pnr (corner|nets|async)" $(SYN_BUILD)/$(1)/flow/corners.log; \
	grep -qE "^pnr nets [0-9]+ with two or more pins, unrouted 0$$" $(SYN_BUILD)/$(1)/flow/corners.log || \
	  { echo "pnr: $(1) has unrouted nets"; exit 1; }

.PHONY: synth synth-blocks ldpc-synth pnr $(PNR_BLOCKS:%=pnr-%) $(PNR_BLOCKS:%=pnr-corners-%) \
	$(SYN_BLOCKS:%=synth-%)

synth:
	@echo "synth: $(SYN_TOP) with $(SYN_TOOL) at the slow corner"
	@$(call SYN_BUILD_RUN,$(SYN_TOP),$(SYN_BUILD)/$(SYN_TOP))
	@grep -E "FLOW-04[012]|PROOF-001" $(SYN_BUILD)/$(SYN_TOP)/synth.log
	@echo "synth: timing $(SYN_TOP) with $(PNR_TOOL) after buffering wide nets"
	@$(call SYN_TIME_RUN,$(SYN_TOP),$(SYN_BUILD)/$(SYN_TOP))
	@python3 tools/synth_report.py $(SYN_BUILD)/$(SYN_TOP) --top $(SYN_TOP) \
	  --log $(SYN_BUILD)/$(SYN_TOP)/synth.log

ldpc-synth:
	@echo "synth: $(LDPC_SYN_TOP) with $(SYN_TOOL) at the slow corner"
	@$(call SYN_BUILD_RUN,$(LDPC_SYN_TOP),$(LDPC_SYN_BUILD),$(LDPC_SYN_LIST),$(LDPC_SYN_SDC))
	@grep -E "FLOW-04[0126]|PROOF-001" $(LDPC_SYN_BUILD)/synth.log
	@echo "synth: timing $(LDPC_SYN_TOP) with $(PNR_TOOL) after buffering wide nets"
	@$(call SYN_TIME_RUN,$(LDPC_SYN_TOP),$(LDPC_SYN_BUILD),$(LDPC_SYN_SDC))
	@python3 tools/synth_report.py $(LDPC_SYN_BUILD) --top $(LDPC_SYN_TOP) \
	  --log $(LDPC_SYN_BUILD)/synth.log --units --split $(foreach unit,$(LDPC_SYN_SPLIT),'$(unit)')

synth-blocks: $(SYN_BLOCKS:%=synth-%)
	@python3 tools/synth_census.py $(SYN_BUILD) $(SYN_BLOCKS) --out $(SYN_BUILD)/census.txt

$(SYN_BLOCKS:%=synth-%): synth-%:
	@echo "synth: block $* alone"
	@$(call SYN_BUILD_RUN,$*,$(SYN_BUILD)/$*)
	@grep -E "FLOW-04[012]" $(SYN_BUILD)/$*/synth.log

pnr: $(PNR_BLOCKS:%=pnr-%)

# slack by corner of a block already laid out, without a new layout
$(PNR_BLOCKS:%=pnr-corners-%): pnr-corners-%:
	@$(call PNR_CORNERS_RUN,$*)

# The flow reads the block's netlist by SYNTH_NETLIST_FILES and skips its own synthesis. The
# virtual port clock follows the clock tree (the ports' timing reference is explained in the SDC).
$(PNR_BLOCKS:%=pnr-%): pnr-%:
	@echo "pnr: synthesizing block $*"
	@$(call SYN_BUILD_RUN,$*,$(SYN_BUILD)/$*)
	@grep -E "FLOW-04[012]" $(SYN_BUILD)/$*/synth.log
	@echo "pnr: laying out block $* with $(PNR_TOOL) under the stock flow"
	@mkdir -p $(SYN_BUILD)/$*/flow
	@cd $(SYN_BUILD)/$*/flow && timeout $(PNR_TIMEOUT) $(MAKE) --no-print-directory \
	  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$* \
	  OPENROAD_EXE=$$(command -v $(PNR_TOOL)) NUM_CORES=$(SYN_THREADS) \
	  SYNTH_NETLIST_FILES=$(abspath $(SYN_BUILD)/$*/$*.v) \
	  PRE_FLOORPLAN_TCL=$(abspath tools/pnr_ports.tcl) PRE_CTS_TCL=$(abspath tools/pnr_ports.tcl) \
	  > flow.log 2>&1 || { tail -30 flow.log; exit 1; }
	@python3 tools/pnr_check.py $(SYN_BUILD)/$*/flow $*
	@$(call PNR_CORNERS_RUN,$*)
