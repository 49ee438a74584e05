# LUD_UNIT empty takes the whole block (make synth, make sta). A unit name takes that unit alone as the top,
# its interface ports flattened by read_slang (make pnr).
LUD_UNIT ?=

ifeq ($(LUD_UNIT),)
export DESIGN_NAME = lud_top
export DESIGN_NICKNAME = lud_top_$(LUD_BUILD)
export VERILOG_TOP_PARAMS = LANES $(LUD_LANES)
else
export DESIGN_NAME = lud_$(LUD_UNIT)
export DESIGN_NICKNAME = lud_$(LUD_UNIT)
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports
ifneq ($(filter $(LUD_UNIT),lane ltssm lfc ltx lrx),)
export VERILOG_TOP_PARAMS = LANES $(LUD_LANES)
endif
# the arbiter of epsch, over its 32 endpoints
ifeq ($(LUD_UNIT),arb_rr)
export VERILOG_TOP_PARAMS = WIDTH 32
endif
endif

export PLATFORM = asap7

export VERILOG_FILES = $(shell $(LUD_ROOT)/scripts/flist.sh $(LUD_ROOT)/rtl/lud_$(LUD_BUILD).f)
export SDC_FILE = $(LUD_ROOT)/syn/constraint.sdc
# the flow cannot read the period from the SDC, which sets it through a variable
export ABC_CLOCK_PERIOD_IN_PS = 3125

export SYNTH_HDL_FRONTEND = slang
# Hierarchical synthesis runs the coarse script twice. FSM extraction in the second run leaves the shift of
# cmd_after_last in lud_csr with a dangling select input, and opt_clean then crashes (Yosys 0.69), so state
# registers are extracted in the first run only.
export SYNTH_ARGS = -noabc -nofsm
export ADDER_MAP_FILE :=
ifeq ($(LUD_UNIT),)
export SYNTH_HIERARCHICAL = 1
else
export SYNTH_HIERARCHICAL = 0
endif

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x128.lef $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# layout
export CORE_UTILIZATION ?= 40
# Each fakeram_256x128 of pbuf_banks has its 269 signal pins on one 84 um edge. With a 2 um halo the macro
# placer sets the 16 macros 4 um apart with pin edges facing those gaps, and the rows stop 2 um short of
# every macro, so the gaps hold no row. Buffers that timing repair puts at the pins were then tens of
# microns from the nearest row, and detailed placement failed after clock-tree synthesis. A 10 um halo
# leaves 16 um of rows beside every macro edge, and the die is made large enough for the wider spacing.
ifeq ($(LUD_UNIT),pbuf_banks)
export MACRO_PLACE_HALO = 10 10
export CORE_UTILIZATION = 20
endif
# At 40% the power grid of dma_ring leaves an M2 channel at the top of the core that it cannot repair
# (PDN-0179)
ifeq ($(LUD_UNIT),dma_ring)
export CORE_UTILIZATION = 38
endif
# epsch_stream_table has about 6,000 ports, more than the die edge of 40% utilization can place
ifeq ($(LUD_UNIT),epsch_stream_table)
export CORE_UTILIZATION = 25
endif
export TNS_END_PERCENT = 100
export POST_FINAL_REPORT_TCL = $(LUD_ROOT)/syn/pnr_report.tcl
export PRE_CTS_TCL = $(LUD_ROOT)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(LUD_ROOT)/syn/pnr_repair.tcl
# Repair aims 20 ps (setup) and 40 ps (hold) past zero, because the parasitics extracted after detailed
# routing differ from the global-route estimates that repair works from.
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = 40
