# Named tools of the flow

# simulator: $(call SIM_RUN,file list,top,seed)
SIM_TOOL ?= poppy
SIM_RUN = $(SIM_TOOL) sim --timescale 1ps/1ps --stop-after-errors 20 -f $(1) --top $(2) --seed $(3)

# Design check before synthesis. The RAM macros are black boxes: the check takes no Liberty, so
# their simulation models are read as trusted files that declare the ports and nothing more.
ELAB_TOOL ?= gatesyn
ELAB_MACROS = $(filter %.v,$(shell cat $(MACRO_LIST)))
# $(call ELAB_RUN_FOR,top,file list)
ELAB_RUN_FOR = $(ELAB_TOOL) lint --top $(1) --rules chip --no-latches \
	$(foreach macro,$(ELAB_MACROS),--ours $(macro) --blackbox $(basename $(notdir $(macro)))) \
	-f $(2)
ELAB_RUN = $(call ELAB_RUN_FOR,rb_top,$(RTL_LIST))

# versions for the tool list
TOOL_VERSIONS = gatesyn laypnr poppy eqcheck
