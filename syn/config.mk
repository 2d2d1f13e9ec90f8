# OpenROAD flow settings for ASAP7, one config for the whole design and for each unit

CW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME ?= cw_demod
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# Sources from the design's file list, without the assertion files
cw_rtl_words = $(foreach word,$(shell sed -e 's://.*::' -e 's:^ *-[fF]  *:@:' $(1)),$(if $(findstring /sva/,$(word))$(filter @%_sva.f,$(word)),,$(if $(filter @%,$(word)),$(call cw_rtl_words,$(CW_ROOT)/$(word:@%=%)),$(word))))
# A unit without a list of its own is found through the // top: line of a shared list, and any other
# module (cw_channel) through the list of the whole design
cw_list_tops = $(shell sed -n '1s:^// *top\: *::p' $(1))
CW_FILE_LIST ?= $(or $(wildcard $(CW_ROOT)/rtl/$(DESIGN_NAME).f),$(firstword $(foreach list,$(filter-out %_sva.f,$(wildcard $(CW_ROOT)/rtl/*.f)),$(if $(filter $(DESIGN_NAME),$(call cw_list_tops,$(list))),$(list)))),$(CW_ROOT)/rtl/cw_demod.f)
$(if $(wildcard $(CW_FILE_LIST)),,$(error No file list $(CW_FILE_LIST) for $(DESIGN_NAME)))
CW_RTL_WORDS := $(call cw_rtl_words,$(CW_FILE_LIST))

export VERILOG_FILES = $(addprefix $(CW_ROOT)/,$(filter %.sv %.v,$(CW_RTL_WORDS)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(CW_ROOT)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(CW_RTL_WORDS))))
export VERILOG_DEFINES = -D CW_ASAP7 $(addprefix -D ,$(patsubst +define+%,%,$(filter +define+%,$(CW_RTL_WORDS))))
export SDC_FILE = $(CW_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# The whole design and a channel keep their units as modules, so that make power can give the dynamic
# power of each. Modules under about 1,000 NAND2 equivalents (clock gates, sine tables) are flattened
# into their parents.
ifneq ($(filter cw_demod cw_channel,$(DESIGN_NAME)),)
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000
endif

# Slow corner for synthesis and repair, both corners for timing sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros behind cw_sram_1p
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
	$(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export MACRO_PLACE_HALO = 2 2
# A unit places its macros itself, see the script
ifeq ($(filter cw_demod cw_channel,$(DESIGN_NAME)),)
export MACRO_PLACEMENT_TCL = $(CW_ROOT)/scripts/pnr_macros.tcl
endif
export GDS_ALLOW_EMPTY = fake.*

# Adders stay with Yosys instead of the platform's full-adder cell map
export ADDER_MAP_FILE :=

# Hold is repaired with 10 ps to spare. Repaired to zero after clock-tree synthesis, the RAM data inputs of
# cw_survivor ended at -4.7 ps at the fast corner and a counter loop of cw_out_buffer at -0.4 ps once the
# routed wires were extracted. The margin is kept small because an enabled flop feeds itself through a
# multiplexer, and that loop sits a few ps above zero at the fast corner. At 20 ps the 936 endpoints of
# cw_out_buffer in reach, 896 of them FIFO flops, ran the repair out of buffers. The RAM pins of cw_survivor
# and cw_coef_ram get 20 ps, because the extracted wires of a routed RAM pin took up to 9 ps from a repair to
# 5 ps in cw_survivor. cw_mf_bank gets 20 ps with a buffer limit of 60 %. Repaired to 10 ps, its symbol queue
# inputs ended 11.3 ps short at the fast corner once routed, and a repair to 30 ps ran out of buffers at 40 %.
ifneq ($(filter cw_coef_ram cw_survivor cw_mf_bank,$(DESIGN_NAME)),)
export HOLD_SLACK_MARGIN ?= 20
else
export HOLD_SLACK_MARGIN ?= 10
endif

# The register banks of cw_ctrl copy about a thousand bits from one gated clock tree to another, and their
# hold repair needs more buffers than the resizer allows by default (scripts/pnr_buffer_limit.tcl). In
# cw_coef_ram the APB address and write data go from the input ports straight to the RAM macro, whose hold
# time is 50 ps, so with an input minimum of 0 each of its 73 pins needs a chain of hold buffers, about as
# many buffers as the unit has cells (the resizer allows at most 100 %). The 256 data inputs of the RAM of
# cw_survivor start 26 ps short of the macro's hold time, and at a margin of 5 ps they took 1,416 buffers, close
# to the default limit. In cw_ingress about 3,200 endpoints, most of them fed from input ports, need about
# 4,100 buffers, and the default limit stopped the flow after clock-tree synthesis. The PCM/FM preparation of
# the branch metric takes its settings from input ports straight into flops, and the default limit stopped it
# in clock-tree synthesis after 1,834 buffers.
ifneq ($(filter cw_ctrl cw_ingress cw_branch_metric_pcmfm,$(DESIGN_NAME)),)
export CW_BUFFER_PERCENT = 40
else ifeq ($(DESIGN_NAME),cw_coef_ram)
export CW_BUFFER_PERCENT = 100
else ifneq ($(filter cw_survivor cw_mf_bank,$(DESIGN_NAME)),)
export CW_BUFFER_PERCENT = 60
endif
ifdef CW_BUFFER_PERCENT
export PRE_CTS_TCL = $(CW_ROOT)/scripts/pnr_buffer_limit.tcl
export PRE_GLOBAL_ROUTE_TCL = $(CW_ROOT)/scripts/pnr_buffer_limit.tcl
endif

# The PCM/FM preparation and the decision unit of the branch metric have more ports than the edge of a core at
# 40 % leaves pin sites for (2,176 and 2,552 pins), so their cores are sized for the pins.
#
# The two flops of the reset synchronizer get a fixed core of 8.64 um square (32 rows), because a core sized
# by utilization is narrower than a row with its tap cells and leaves detailed placement no legal site
ifeq ($(DESIGN_NAME),cw_reset_sync)
export DIE_AREA = 0 0 10.8 10.8
export CORE_AREA = 1.08 1.08 9.72 9.72
else ifeq ($(DESIGN_NAME),cw_branch_metric_pcmfm)
export CORE_UTILIZATION ?= 35
else ifeq ($(DESIGN_NAME),cw_branch_metric_decision)
export CORE_UTILIZATION ?= 20
else
export CORE_UTILIZATION ?= 40
endif

# The coefficient RAM macro is 42 um tall, more than the side of a square core for the unit's few cells
ifeq ($(DESIGN_NAME),cw_coef_ram)
export CORE_ASPECT_RATIO = 3
endif
export PLACE_DENSITY ?= 0.60
