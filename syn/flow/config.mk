GR_FLOW_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS := $(sort $(basename $(notdir $(wildcard $(SRAM_DIR)/lef/RM_IHPSG13_*_bm_bist.lef))))

export PLATFORM = ihp-sg13g2
export DESIGN_NAME ?= gr_ctc_payload
export VERILOG_FILES ?=
export SDC_FILE = $(GR_FLOW_DIR)/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_DEFINES = -D GR_SRAM_MACROS

# The gateway variant elaborates a unit laid out alone with the gateway build's configuration.
ifeq ($(FLOW_VARIANT),gateway)
VERILOG_DEFINES += -D GR_UNIT_GATEWAY
endif

# The demod variant lays out a unit of the demodulator. The plan and the matched filter grow with
# the carrier count and are past 40,000 cells at 16 carriers, so they take the small build of the
# tests (two carriers, 16-bit counter) through their CFG parameter. The filter's shared taps keep
# it past 40,000 cells even then.
ifeq ($(FLOW_VARIANT),demod)
ifneq ($(filter gr_dmd_plan gr_dmd_mf,$(DESIGN_NAME)),)
export VERILOG_TOP_PARAMS = CFG gr_dmd_pkg::GR_DMD_CFG_SMALL
endif
endif

# Mapping for area. Adders take the default carry chain instead of the Kogge-Stone map, and
# the recursion loops still close with margin (make timing-acs for the loops alone).
export ABC_AREA ?= 1
export SYNTH_OPERATIONS_ARGS ?= -booth

# ABC picks its wire-load model from the area that it maps, so a flat window gets the largest
# model and a buffer on nearly every net, which placement removes again. Modules above 1,000
# NAND2 equivalents keep their boundaries and their own, smaller models.
export SYNTH_HIERARCHICAL ?= 1
export SYNTH_MINIMUM_KEEP_SIZE ?= 1000

# SRAM macros and corners
export CORNERS = slow fast
export ADDITIONAL_LEFS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)
export PDN_TCL = $(GR_FLOW_DIR)/pdn.tcl
export GR_FLOW_DIR

# Floorplan, placement and timing repair
export MAKE_TRACKS = $(GR_FLOW_DIR)/make_tracks.tcl
export CORE_UTILIZATION ?= 40
# Units that are mostly macros: at 40 % the boundary store's macros are wider than its die,
# and macro placement finds no tiling for the memories' banks. The demodulator's ring buffer is
# mostly its two-port macros.
ifneq ($(filter gr_bnd_store gr_input_mem gr_ext_mem gr_dec_mem gr_dmd_buf,$(DESIGN_NAME)),)
export CORE_UTILIZATION = 20
endif
# The iteration controller has 2,448 ports, which do not fit two tracks apart around its die
# at 40 %.
ifeq ($(DESIGN_NAME),gr_iter_ctrl)
export CORE_UTILIZATION = 30
endif
# The sequencer's eight RM_IHPSG13_1P_64x64 macros are 784 um wide with every pin on the long
# edge. The macro placer stacks them in one column, whose channels cannot carry the nets, so a
# script (macros_columns.tcl) places them in two columns of four with every pin edge on a logic
# channel, in a die sized for it (channels of 71 um at the core edges and 142 um in the middle,
# vertical gaps of 55 um beside each column and 110 um between them).
ifeq ($(DESIGN_NAME),gr_siso_ctrl)
export DIE_AREA = 0 0 1823.52 574.56
export CORE_AREA = 17.28 17.01 1806.24 557.55
export MACRO_PLACEMENT_TCL = $(GR_FLOW_DIR)/macros_columns.tcl
export GR_MACRO_COLUMNS = 2
export CORE_UTILIZATION =
endif
# The recursion processors and the DMA slot table are dense meshes of multiplexers and adders,
# whose pins crowd Metal2 and Metal3. Detailed routing started with 5,756 to 17,260 violations
# at 40 % and a placement density of 0.60, so these units get a larger die and spread their cells.
ifneq ($(filter gr_fwd_proc gr_bwd_proc gr_dma_slots,$(DESIGN_NAME)),)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.45
endif
# Pins sit two tracks apart. At one track the clock pin, which has the wider spacing of its
# non-default rule, leaves violations that detailed routing never removes.
export PLACE_PINS_ARGS ?= -min_distance 2 -min_distance_in_tracks
export PLACE_DENSITY ?= 0.60
export HOLD_SLACK_MARGIN = 0.2
export PRE_CTS_TCL = $(GR_FLOW_DIR)/repair_limit.tcl
export PRE_GLOBAL_ROUTE_TCL = $(GR_FLOW_DIR)/repair_limit.tcl
export FASTROUTE_TCL = $(GR_FLOW_DIR)/fastroute.tcl
# The context queue's input ports drive the data pins of its FIFO macros, whose hold time is
# 0.84 ns to 0.97 ns at the slow corner. Every such path gets a delay cell before global routing
# (hold_inputs.tcl), because routing took up to 0.42 ns of their hold slack after the repair.
# The slack after clock tree synthesis does not pick them out, since a path above 0.6 ns there
# ended at -0.027 ns, so the threshold is above any of them.
ifeq ($(DESIGN_NAME),gr_ctx_queue)
export PRE_GLOBAL_ROUTE_TCL = $(GR_FLOW_DIR)/hold_inputs.tcl
export GR_HOLD_INPUT_SLACK = 2.0
export GR_HOLD_INPUT_CELL = sg13g2_dlygate4sd3_1
endif
export TNS_END_PERCENT = 100

# Setup and hold slack by corner after global routing and in the final report
# (reports/.../corner_slack_grt.rpt and corner_slack_final.rpt)
export POST_GLOBAL_ROUTE_TCL ?= $(GR_FLOW_DIR)/corner_slack.tcl
export POST_FINAL_REPORT_TCL ?= $(GR_FLOW_DIR)/corner_slack_final.tcl
