# Layout of one block on asap7
#
# DESIGN_NAME picks the block (rb_par, rb_tim and so on) on the command line. The netlist comes
# from synthesis in build/syn, so the flow's own synthesis is skipped.

RB_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME ?= rb_par
export DESIGN_NICKNAME = $(DESIGN_NAME)

export SYNTH_NETLIST_FILES = $(RB_HOME)/build/syn/$(DESIGN_NAME)/$(DESIGN_NAME).v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(RB_HOME)/syn/rb_top.sdc

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros of the design
RB_MACROS = fakeram7_2048x39 fakeram7_256x32 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(RB_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
# Keep 10 um channels between macros. With 2 um the router left spacing faults on M4 beside
# the macros' own power pins. The 128-word register files, no longer used, left router
# violations at their pin edges with 5 um and 10 um alike. Every block over fakeregfile_64x64
# routes clean at 5 um.
export MACRO_PLACE_HALO = 5 5
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Pad hold past zero so that routing does not leave small hold violations
export HOLD_SLACK_MARGIN = 10

# Repair hold in the carrier unit once more after the clock tree, with up to 50 % new buffers.
# Its pipeline stages run flop to flop over several thousand bits, and each needs a hold buffer
# at BC. With the default limit of 20 % the routed block kept 1,427 ends short by up to 23 ps,
# and a margin of 5 ps instead of 10 left 4 ends at -2 ps after detailed routing.
ifeq ($(DESIGN_NAME),rb_car)
export POST_CTS_TCL = $(RB_HOME)/syn/hold_repair.tcl
export RB_HOLD_BUFFER_PERCENT = 50
endif

# Repair hold in the parity unit the same way, with up to 50 %. With its reset input timed,
# removal adds the reset pins of 1,525 flops to the ends that need hold buffers. With the default
# limit the repair stopped at its limit and left 1,333 ends short by up to 12.8 ps.
ifeq ($(DESIGN_NAME),rb_par)
export POST_CTS_TCL = $(RB_HOME)/syn/hold_repair.tcl
export RB_HOLD_BUFFER_PERCENT = 50
endif

# Repair hold in the decoder's output unit the same way, with up to 50 %. With the reset input
# timed and the killed mark added, its default repairs stopped at their limit and left 123 ends
# short by up to 6.6 ps at BC.
ifeq ($(DESIGN_NAME),rb_dec_out)
export POST_CTS_TCL = $(RB_HOME)/syn/hold_repair.tcl
export RB_HOLD_BUFFER_PERCENT = 50
endif

# Repair hold in the register block the same way, with up to 60 %. The APB write data reaches
# some 6,000 registers there, and the port clock has one latency over both corners, so these
# inputs read about 100 ps early at WC. With the default limit both repairs of the flow stopped
# at their limit, and 2,156 ends missed hold by up to 27 ps at BC.
ifeq ($(DESIGN_NAME),rb_reg)
export POST_CTS_TCL = $(RB_HOME)/syn/hold_repair.tcl
export RB_HOLD_BUFFER_PERCENT = 60
endif
