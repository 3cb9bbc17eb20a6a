# OpenROAD flow configuration

REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Design, one layout top and its parameters
# The whole design is far too large for one layout, so there is no default top.
ifeq ($(DESIGN_NAME),)
$(error no DESIGN_NAME, run make pnr DESIGN=<layout top> or make pnr for every layout of the build)
endif
export DESIGN_NAME
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export PLATFORM = ihp-sg13g2
export VERILOG_TOP_PARAMS ?=

# Settings by unit
# A setting named after the layout top, such as DIE_SIDE_rsc_encoder_pnr, applies to that unit.
# Where the unit's floorplan differs between one and two steps a clock, a setting that ends in
# the top's STEPS value, such as DIE_SIDE_rsc_llr_store_pnr_steps2, comes first. A top with a
# STEPS parameter must get STEPS from DESIGN_PARAMS, because its own default could differ from
# the value that picks the settings.
TOP_STEPS := $(shell python3 $(REPO_ROOT)/scripts/pnr_stamp.py steps $(DESIGN_NAME) $(VERILOG_TOP_PARAMS))
ifneq ($(.SHELLSTATUS),0)
$(error $(TOP_STEPS))
endif
unit_setting = $(or $($(1)_$(DESIGN_NAME)_steps$(TOP_STEPS)),$($(1)_$(DESIGN_NAME)))
unit_file = $(firstword $(wildcard $(REPO_ROOT)/syn/units/$(DESIGN_NAME)_steps$(TOP_STEPS)_$(1)) \
  $(wildcard $(REPO_ROOT)/syn/units/$(DESIGN_NAME)_$(1)))

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_FILES := $(addprefix $(REPO_ROOT)/,$(shell grep -v '^\#' $(REPO_ROOT)/rtl/rsc_large.f)) \
  $(wildcard $(REPO_ROOT)/syn/units/$(DESIGN_NAME).sv)
export SDC_FILE = $(REPO_ROOT)/syn/rsc.sdc

# Make expands every exported recursive variable for each $(shell) call of the flow, which
# took minutes per step, so the values that run a shell are set once here.
export ABC_CLOCK_PERIOD_IN_PS := $(shell sed -nE "s/^set clk_period (.+)|.* -period (.+) .*/\1\2/p" \
  $(SDC_FILE) | head -1 | awk '{print $$1*1000}')

# SRAM macros with ready views in the platform
SRAM_MACROS = \
  RM_IHPSG13_1P_64x64_c2_bm_bist \
  RM_IHPSG13_1P_256x48_c2_bm_bist \
  RM_IHPSG13_1P_256x64_c2_bm_bist \
  RM_IHPSG13_1P_512x64_c2_bm_bist \
  RM_IHPSG13_1P_1024x8_c2_bm_bist \
  RM_IHPSG13_1P_1024x16_c2_bm_bist \
  RM_IHPSG13_1P_1024x64_c2_bm_bist \
  RM_IHPSG13_1P_2048x64_c2_bm_bist \
  RM_IHPSG13_1P_4096x8_c3_bm_bist \
  RM_IHPSG13_1P_4096x16_c3_bm_bist
SRAM_DIR = $(FLOW_HOME)/platforms/$(PLATFORM)

# The macro liberty files give max_capacitance in farads under a pF unit, which the resizer
# rejects as zero. The flow reads copies with the value in pF, made in the work folder. A copy
# is replaced only when it changes, because the flow reads this file for every step and a newer
# liberty file makes it run synthesis again.
SRAM_LIB_DIR := $(or $(WORK_HOME),$(REPO_ROOT)/build/pnr)/sram_lib
SRAM_LIB_COPIES := $(shell mkdir -p $(SRAM_LIB_DIR) && \
  for lib in $(SRAM_DIR)/lib/RM_IHPSG13_1P_*.lib; do \
    copy=$(SRAM_LIB_DIR)/$$(basename $$lib); \
    sed 's/max_capacitance  : "6.4e-14"/max_capacitance  : 0.064/' $$lib > $$copy.new; \
    if cmp -s $$copy.new $$copy; then rm $$copy.new; else mv $$copy.new $$copy; fi; \
  done)

export ADDITIONAL_LEFS += $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS += $(foreach m,$(SRAM_MACROS),$(SRAM_LIB_DIR)/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS += $(foreach m,$(SRAM_MACROS),$(SRAM_LIB_DIR)/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS += $(foreach m,$(SRAM_MACROS),$(SRAM_LIB_DIR)/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS += $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)

# Dual-port macro of the frame buffers and extrinsic arrays at two steps a clock. The platform
# has no views of it, so they come from the PDK, whose liberty files give max_capacitance in pF.
DUAL_PORT_MACROS = RM_IHPSG13_2P_1024x16_c2_bm_bist
DUAL_PORT_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

export ADDITIONAL_LEFS += $(foreach m,$(DUAL_PORT_MACROS),$(DUAL_PORT_DIR)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS += $(foreach m,$(DUAL_PORT_MACROS),$(DUAL_PORT_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS += $(foreach m,$(DUAL_PORT_MACROS),$(DUAL_PORT_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS += $(foreach m,$(DUAL_PORT_MACROS),$(DUAL_PORT_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS += $(foreach m,$(DUAL_PORT_MACROS),$(DUAL_PORT_DIR)/gds/$(m).gds)

# Sign-off corners
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = $(or $(call unit_setting,HOLD_SLACK_MARGIN),0.2)
export SETUP_SLACK_MARGIN = $(or $(call unit_setting,SETUP_SLACK_MARGIN),0)
export REPAIR_BUFFER_PERCENT = $(or $(call unit_setting,REPAIR_BUFFER_PERCENT),20)
export PRE_CTS_TCL = $(REPO_ROOT)/syn/repair_limits.tcl
export PRE_GLOBAL_ROUTE_TCL = $(REPO_ROOT)/syn/repair_limits.tcl

# Per-unit hold repair
# After CTS a flop fed straight from an input port misses hold by up to 0.24 ns, and a macro input
# by up to 1.7 ns. A unit with many such inputs needs one or more buffers each, so it is repaired
# to 0.1 ns and, unless large, with a buffer limit of 100 % of its instances.
HOLD_SLACK_MARGIN_rsc_axi_mgr_pnr = 0.1
HOLD_SLACK_MARGIN_rsc_qpp_gen_pnr = 0.1
REPAIR_BUFFER_PERCENT_rsc_qpp_gen_pnr = 100
HOLD_SLACK_MARGIN_rsc_out_packer_pnr = 0.1
REPAIR_BUFFER_PERCENT_rsc_out_packer_pnr = 100
REPAIR_BUFFER_PERCENT_rsc_encoder_pnr = 100
HOLD_SLACK_MARGIN_rsc_ingress_pnr = 0.1
REPAIR_BUFFER_PERCENT_rsc_ingress_pnr = 100
HOLD_SLACK_MARGIN_rsc_htu = 0.1
REPAIR_BUFFER_PERCENT_rsc_htu = 100
HOLD_SLACK_MARGIN_rsc_iter_ctrl_pnr = 0.1
REPAIR_BUFFER_PERCENT_rsc_iter_ctrl_pnr = 100
HOLD_SLACK_MARGIN_rsc_job_engine_pnr = 0.1
REPAIR_BUFFER_PERCENT_rsc_job_engine_pnr = 100
HOLD_SLACK_MARGIN_rsc_dec_mem = 0.1
REPAIR_BUFFER_PERCENT_rsc_dec_mem = 100

# Per-unit die and density
# The pins sit two tracks apart, about 4.4 per um of die side. The output packer's pins would
# fit 600 um, but 800 um keeps its 14,638 cells near 35 % utilization. The QPP generator stalled
# in detailed routing at 77 % in a 200 um die, and the frame synchronizer at 37 % utilization.
# The output packer's detailed routing started with 22,882 violations at a density of 0.6 and
# with 14,159 at 0.4 with more of Metal2 and Metal3 kept free.
DIE_SIDE_rsc_qpp_gen_pnr = 280
# At two steps a clock its 6,709 cells (73,791 um^2) filled 66 % of the core of a 380 um die, near where it stalled
# at one step, so its die brings them near 40 %.
DIE_SIDE_rsc_qpp_gen_pnr_steps2 = 480
DIE_SIDE_rsc_out_packer_pnr = 800
PLACE_DENSITY_rsc_out_packer_pnr = 0.4
GRT_LAYER_ADJUSTMENT_rsc_out_packer_pnr = Metal2 0.3 Metal3 0.2 Metal4 0.05 Metal5 0.05
CORE_UTILIZATION_rsc_frame_sync_pnr = 30
PLACE_DENSITY_rsc_frame_sync_pnr = 0.45

# Floorplan and power
# The IHP power ring needs a core of at least 100 um, so small units get a fixed square die
# with the core 20 um inside it.
DIE_SIDE_rsc_ingress_pnr = 200

# SISO engine sub-units
DIE_SIDE_rsc_output_calc = 240
# At two steps a clock the output calculation's 5,040 cells (65,963 um^2) need 195 % of the 240 um die's core, so
# its die gives them about 35 %.
DIE_SIDE_rsc_output_calc_steps2 = 480

# SRAM macro units
# The LLR store's 32 macros fill 69 % of its core. The macro placer needed a 1,700 um die and
# scattered the banks, so a grid of four rows with the pins facing a channel is fixed instead.
DIE_SIDE_rsc_llr_store_pnr = 1560
# At two steps a clock each bank of each buffer is one dual-port macro of 403 um by 385 um. The 16
# stand in four rows of four, with a column pitch of 12 strap pitches, which needs a 1,900 um die.
DIE_SIDE_rsc_llr_store_pnr_steps2 = 1900

# The encoder's 3,301 port bits fit 800 um, but there its cells filled 57 % of the core left by
# its two macros after placement, and 940 um brings them near 35 %.
DIE_SIDE_rsc_encoder_pnr = 940
# Its first detailed routing pass at a density of 0.6 started with 19,399 violations, as the
# output packer's did, so it gets the output packer's density and layer settings.
PLACE_DENSITY_rsc_encoder_pnr = 0.4
GRT_LAYER_ADJUSTMENT_rsc_encoder_pnr = Metal2 0.3 Metal3 0.2 Metal4 0.05 Metal5 0.05
# Repaired to 0.1 ns, an interleaver macro address pin missed hold by 0.086 ns at the fast corner
# after detailed routing, so the encoder gets 0.3 ns of hold margin. Its routed wires take 0.29 ns
# of that at a macro data pin.
HOLD_SLACK_MARGIN_rsc_encoder_pnr = 0.3

# At S = 2 the iteration controller's 12 macros stood in three columns with 40 um channels on a
# 1,620 um die, where global routing ended with 8,225 overflows between the columns and along the
# bottom edge. With a band of cells at least 146 um wide in front of every macro, a 117 um spine
# and the pins only at the band ends, it needs a 1,700 um die, and global routing of
# make pnr DESIGN=rsc_iter_ctrl_pnr ends without overflow.
DIE_SIDE_rsc_iter_ctrl_pnr = 1700
# At two steps a clock each extrinsic array bank is four dual-port macros in place of one 4096x16
# macro. Their grid of four by four and the decision memory column beside it take a 2,600 um die.
DIE_SIDE_rsc_iter_ctrl_pnr_steps2 = 2600
# There hold repair put 16 delay cells on the path from the i2o_addr ports to the tail flops of
# the extrinsic banks, because those ports also feed the macro address pins across the die. Setup
# fell from 0.245 ns after global routing to -0.563 ns after detailed routing, so repair keeps
# 1.5 ns of setup slack, and hold cells go where they leave it.
SETUP_SLACK_MARGIN_rsc_iter_ctrl_pnr_steps2 = 1.5
# The max-log-MAP recursion's path from its metric register through one step to the read_metric
# ports used all of its port budget after global routing at two steps a clock, so repair keeps
# 1 ns of setup slack there.
SETUP_SLACK_MARGIN_rsc_map_recursion_pnr_steps2 = 1.0

# The large build's decision memory (rsc_dec_mem at S = 8) has 16 macros of 784 um by 64 um in
# two columns of four facing pairs. The macros block both vertical routing layers (Metal2 and
# nearly all of Metal4), so every wire between the channels runs in the 236 um spine or the 75 um
# and 80 um margins, which take a 2,000 um die.
DIE_SIDE_rsc_dec_mem = 2000

# The job engine's 5,575 port bits would need a 1,270 um die two tracks apart, so they sit one
# track apart on Metal2 and Metal3, which needs about 640 um. Its cells then set the die: the
# 13,821 cells (0.264 mm^2) of a plain Yosys mapping fill 36 % of the core of a 900 um die.
DIE_SIDE_rsc_job_engine_pnr = 900
# At a density of 0.6 its first detailed routing pass ended with 39,242 violations, most of them
# Metal2 shorts and spacing, so it gets the output packer's density and layer settings.
PLACE_DENSITY_rsc_job_engine_pnr = 0.4
GRT_LAYER_ADJUSTMENT_rsc_job_engine_pnr = Metal2 0.3 Metal3 0.2 Metal4 0.05 Metal5 0.05
# The reliability update's two runs at 35 % utilization and a density of 0.6 did not finish
# detailed routing (7,215 violations after the second pass). Each bit of xchg_delta and xchg_win
# drives every stage of its state, so it gets a sparser core and the output packer's density and
# layer settings.
CORE_UTILIZATION_rsc_rtu_pnr = 25
PLACE_DENSITY_rsc_rtu_pnr = 0.4
GRT_LAYER_ADJUSTMENT_rsc_rtu_pnr = Metal2 0.3 Metal3 0.2 Metal4 0.05 Metal5 0.05
# At two steps a clock its 38,459 cells at 25 % ended the third detailed routing pass with 16,586
# violations, nearly all Metal2 spacing and shorts between packed cells, so they get a sparser core
# and padding beside each cell in placement.
CORE_UTILIZATION_rsc_rtu_pnr_steps2 = 20
PLACE_DENSITY_rsc_rtu_pnr_steps2 = 0.45
CELL_PAD_GLOBAL_rsc_rtu_pnr_steps2 = 2
CELL_PAD_DETAIL_rsc_rtu_pnr_steps2 = 1

# Max-log-MAP engine sub-units
# Every write data bit of a buffer goes from its port through a write enable select to a flop
# of every entry, so it is repaired like the units with flop inputs. The window banks are the
# same module.
HOLD_SLACK_MARGIN_rsc_map_buffer_pnr = 0.1
REPAIR_BUFFER_PERCENT_rsc_map_buffer_pnr = 100
# The LLR stage's first detailed routing pass at a density of 0.6 ended with 21,883 violations,
# most of them Metal2 spacing and shorts, so it gets the output packer's density and layer settings.
PLACE_DENSITY_rsc_map_llr_pnr = 0.4
GRT_LAYER_ADJUSTMENT_rsc_map_llr_pnr = Metal2 0.3 Metal3 0.2 Metal4 0.05 Metal5 0.05

ifeq ($(DESIGN_NAME),rsc_job_engine_pnr)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
DIE_SIDE ?= $(call unit_setting,DIE_SIDE)
ifneq ($(DIE_SIDE),)
export DIE_AREA = 0 0 $(DIE_SIDE) $(DIE_SIDE)
export CORE_AREA := 20 20 $(shell expr $(DIE_SIDE) - 20) $(shell expr $(DIE_SIDE) - 20)
else
export CORE_UTILIZATION ?= $(or $(call unit_setting,CORE_UTILIZATION),35)
endif
export PLACE_DENSITY ?= $(or $(call unit_setting,PLACE_DENSITY),0.6)
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = $(or $(call unit_setting,CELL_PAD_GLOBAL),0)
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = $(or $(call unit_setting,CELL_PAD_DETAIL),0)

# Global routing capacity
# The platform holds back 5 % of every routing layer. A unit whose detailed routing starts with
# many Metal2 shorts gets more held back on Metal2 and Metal3, so that long wires go up to Metal4
# and Metal5, which are otherwise nearly empty.
export FASTROUTE_TCL = $(REPO_ROOT)/syn/fastroute.tcl
export GRT_LAYER_ADJUSTMENT = $(or $(call unit_setting,GRT_LAYER_ADJUSTMENT),Metal2-Metal5 0.05)
export MACRO_PLACE_HALO ?= $(or $(call unit_setting,MACRO_PLACE_HALO),40 40)
# Fixed macro locations, for a unit that has a file of them
export MACRO_PLACEMENT_TCL = $(call unit_file,macros.tcl)
# Pin segments, for a unit that has a file of them
export PRE_IO_PLACEMENT_TCL = $(call unit_file,pins.tcl)

# The power ring ends 16.5 um outside the core, and with less than 20 um to the die edge its
# Metal3 vias come too close to the pins on the left and right edges
export CORE_MARGIN = 20
export PDN_TCL = $(REPO_ROOT)/syn/pdn.tcl

# Slack of each corner and routed nets for the results table
export POST_FINAL_REPORT_TCL = $(REPO_ROOT)/syn/final_checks.tcl

# Decap cells break rule M1.b, so fill uses filler cells only
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

export NUM_CORES ?= $(shell nproc)
