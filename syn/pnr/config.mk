# OpenROAD flow configuration for one layout run of a unit of mcf_top on ASAP7
#
# The flow's Makefile includes this file with PNR_UNIT set to one run of the
# table below and PNR_REPO to the repository root (make pnr sets both).

PNR_UNIT ?= first_stage
PNR_REPO ?= $(abspath $(dir $(DESIGN_CONFIG))/../..)

export PLATFORM = asap7
export DESIGN_NICKNAME = $(PNR_UNIT)

# Sources: the whole block, the macro models and the layout harnesses. slang
# elaborates only what lies below the run's top module, and the macro models
# are replaced by their Liberty views.
PNR_RTL_FILES := $(addprefix $(PNR_REPO)/,$(shell grep -v '^\s*\(#\|$$\)' $(PNR_REPO)/rtl/mcf_top.f))
export VERILOG_FILES = $(PNR_RTL_FILES) $(wildcard $(PNR_REPO)/rtl/macros/*.v) \
	$(PNR_REPO)/syn/pnr/mcf_fft_lane_pair.v $(PNR_REPO)/syn/pnr/mcf_fft_lane_stages.v \
	$(PNR_REPO)/syn/pnr/mcf_fft_pipeline_end.v
export VERILOG_INCLUDE_DIRS = $(PNR_REPO)/rtl
export SDC_FILE = $(PNR_REPO)/syn/pnr/constraints.sdc

# Synthesis and corners
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros (1R1W register files) behind mcf_ram_1r1w
PNR_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# The constant tables (twiddles, sine, inverse window) are case statements
# that Yosys turns into ROMs, the largest 512 x 35, before mapping them to
# logic. The limit is raised to that ROM, because every RAM over 4,096 bits is
# a macro instance inside mcf_ram_1r1w. syn/pnr_report.py fails a run whose
# mem.json holds a writable memory over 4,096 bits.
export SYNTH_MEMORY_MAX_BITS = 17920

# Clock tree. The flow builds one tree for the RAM macros and one for the
# registers. With its default macro clusters (up to 4 macros across 67 um)
# the reorder's macro tree had leaf wires of about 360 um and reached the
# macros about 300 ps after the registers, which left over 800 hold
# violations at the macro data pins and more hold buffers than detailed
# placement could fit. Clusters of two macros keep the leaf wires short (a
# cluster size of one stops the tool).
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets \
	-macro_clustering_size 2 -macro_clustering_max_diameter 20

# Hold repair target of the runs that take it below. The flow repairs hold
# after clock tree synthesis and again after global routing, with estimated
# wires, and does not repair after detailed routing. In the scheduler,
# lane_pair and input_memory runs the routed wires then took up to 12.4 ps
# off the repaired slack, so those runs repair to +40 ps instead of zero.
# Sign-off still takes zero.
PNR_HOLD_MARGIN = 40

# Floorplan defaults, changed per run below
export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60

# Reduced block size of the runs that take a channel count
PNR_REDUCED = NUM_CHANNELS 4 INPUT_WORDS 8192 NUM_RETENTION 2

# Runs: top module, parameters and floorplan. A block run takes the
# parameters of its instances in the run that reads it.
ifeq ($(PNR_UNIT),track_capture)
  # At 50 % its detailed routing still had 458 violations after three
  # passes and three hours, so we give the router more room
  export DESIGN_NAME = mcf_track_capture
  export VERILOG_TOP_PARAMS = NUM_CHANNELS 4
  export CORE_UTILIZATION = 40
else ifeq ($(PNR_UNIT),track_stale)
  export DESIGN_NAME = mcf_track_stale
else ifeq ($(PNR_UNIT),retention)
  export DESIGN_NAME = mcf_retention
  export VERILOG_TOP_PARAMS = NUM_CHANNELS 4 NUM_RETENTION 2
  export CORE_UTILIZATION = 30
else ifeq ($(PNR_UNIT),search_lane)
  export DESIGN_NAME = mcf_search_lane
  export VERILOG_TOP_PARAMS = ADDRESS_W 7 DEPTH 65 CORRELATION_W 39
  export CORE_UTILIZATION = 40
else ifeq ($(PNR_UNIT),window_taps)
  export DESIGN_NAME = mcf_window_taps
else ifeq ($(PNR_UNIT),acquisition)
  # With the lanes and taps as macros, the search, gather and controller
  # logic still map to 40,730 cells at two buffers, so we take one
  export DESIGN_NAME = mcf_acquisition
  export VERILOG_TOP_PARAMS = NUM_CHANNELS 4 NUM_RETENTION 1
  PNR_BLOCKS = search_lane/mcf_search_lane window_taps/mcf_window_taps
else ifeq ($(PNR_UNIT),registers)
  # At four channels the pilot tables fall under the macro threshold and
  # map to about 26,000 cells of flops and multiplexers, and the run to
  # 55,714, so we take two
  export DESIGN_NAME = mcf_registers
  export VERILOG_TOP_PARAMS = NUM_CHANNELS 2 INPUT_WORDS 8192 NUM_RETENTION 2
else ifeq ($(PNR_UNIT),divider)
  export DESIGN_NAME = mcf_divider
  export VERILOG_TOP_PARAMS = NUMERATOR_W 36 DENOMINATOR_W 29 INTEGER_W 5 FRACTION_W 18 TAG_W 67
else ifeq ($(PNR_UNIT),accumulate)
  export DESIGN_NAME = mcf_estimator_accumulate
else ifeq ($(PNR_UNIT),estimator)
  export DESIGN_NAME = mcf_fine_estimator
  PNR_BLOCKS = divider/mcf_divider accumulate/mcf_estimator_accumulate
else ifeq ($(PNR_UNIT),rotator)
  export DESIGN_NAME = mcf_rotator
else ifeq ($(PNR_UNIT),derotator)
  export DESIGN_NAME = mcf_derotator
  export VERILOG_TOP_PARAMS = NUM_CHANNELS 4 NUM_RETENTION 2
  PNR_BLOCKS = rotator/mcf_rotator
else ifeq ($(PNR_UNIT),combiner)
  export DESIGN_NAME = mcf_window_combiner
  PNR_BLOCKS = window_taps/mcf_window_taps
else ifeq ($(PNR_UNIT),ingress)
  export DESIGN_NAME = mcf_ingress
  export VERILOG_TOP_PARAMS = NUM_CHANNELS 4 INPUT_WORDS 8192
else ifeq ($(PNR_UNIT),scheduler)
  export DESIGN_NAME = mcf_scheduler
  export VERILOG_TOP_PARAMS = $(PNR_REDUCED)
  export HOLD_SLACK_MARGIN = $(PNR_HOLD_MARGIN)
else ifeq ($(PNR_UNIT),lane_pair)
  export DESIGN_NAME = mcf_fft_lane_pair
  export CORE_UTILIZATION = 40
  export HOLD_SLACK_MARGIN = $(PNR_HOLD_MARGIN)
else ifeq ($(PNR_UNIT),reorder)
  # Room for the hold buffers in front of the 71 macros
  export DESIGN_NAME = mcf_reorder
  export CORE_UTILIZATION = 30
  export PRE_GLOBAL_ROUTE_TCL = $(PNR_REPO)/syn/pnr/reorder_route.tcl
else ifeq ($(PNR_UNIT),input_memory)
  # The whole input memory at full size, 320 macros in 20 groups. The macro
  # placer found no solution for them at 35 % utilization, so they stand in
  # a fixed grid of groups (input_memory_macros.tcl) on a die sized for it.
  export DESIGN_NAME = mcf_input_memory
  export VERILOG_TOP_PARAMS = INPUT_WORDS 40960
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 480 630
  export CORE_AREA = 2 2 478 628
  export MACRO_PLACEMENT_TCL = $(PNR_REPO)/syn/pnr/input_memory_macros.tcl
  export HOLD_SLACK_MARGIN = $(PNR_HOLD_MARGIN)
else ifeq ($(PNR_UNIT),track_loop)
  export DESIGN_NAME = mcf_track_loop
  export VERILOG_TOP_PARAMS = NUM_CHANNELS 4
else ifeq ($(PNR_UNIT),first_stage)
  export DESIGN_NAME = mcf_fft_first_stage
else ifeq ($(PNR_UNIT),lane_stages_2_3)
  # Delay lines on macros as in lane_pair, so its hold repair target too
  export DESIGN_NAME = mcf_fft_lane_stages
  export VERILOG_TOP_PARAMS = FIRST_STAGE 2 LAST_STAGE 3
  export HOLD_SLACK_MARGIN = $(PNR_HOLD_MARGIN)
else ifeq ($(PNR_UNIT),lane_stage_5)
  export DESIGN_NAME = mcf_fft_lane_stages
  export VERILOG_TOP_PARAMS = FIRST_STAGE 5 LAST_STAGE 5
else ifeq ($(PNR_UNIT),lane_stages_6_9)
  export DESIGN_NAME = mcf_fft_lane_stages
  export VERILOG_TOP_PARAMS = FIRST_STAGE 6 LAST_STAGE 9
else ifeq ($(PNR_UNIT),pipeline_end)
  export DESIGN_NAME = mcf_fft_pipeline_end
else
  $(error PNR_UNIT $(PNR_UNIT) is not a layout run of syn/pnr/config.mk)
endif

# Runs that are read as macros by other runs. They route up to M5 and bring
# their own power ring with pins on M5, as the platform's block grid does.
PNR_BLOCK_RUNS = search_lane window_taps divider accumulate rotator
ifneq ($(filter $(PNR_UNIT),$(PNR_BLOCK_RUNS)),)
  export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
  export MAX_ROUTING_LAYER = M5
endif

# A run with PNR_BLOCKS (run/module pairs) reads those modules as macros,
# from the abstract and the layout that make pnr writes in the block run's
# own folder. The platform's grid for blocks straps their M5 pins from M6.
ifneq ($(PNR_BLOCKS),)
  PNR_BLOCK_DIRS = $(foreach block,$(PNR_BLOCKS),$(abspath $(WORK_HOME)/..)/$(dir $(block))results/$(PLATFORM)/$(dir $(block))base)
  PNR_BLOCK_STEMS = $(join $(addsuffix /,$(PNR_BLOCK_DIRS)),$(notdir $(PNR_BLOCKS)))
  export SYNTH_BLACKBOXES = $(notdir $(PNR_BLOCKS))
  export SYNTH_CANONICALIZE_TCL = $(PNR_REPO)/syn/pnr/block_parameters.tcl
  export ADDITIONAL_LEFS += $(addsuffix .lef,$(PNR_BLOCK_STEMS))
  export ADDITIONAL_GDS += $(addsuffix /6_final.gds,$(PNR_BLOCK_DIRS))
  export WC_LIB_FILES += $(addsuffix _WC.lib,$(PNR_BLOCK_STEMS))
  export BC_LIB_FILES += $(addsuffix _BC.lib,$(PNR_BLOCK_STEMS))
  export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl
  export CORE_MARGIN = 2
endif

# Per-corner slack and unrouted nets for syn/pnr_report.py
export POST_FINAL_REPORT_TCL = $(PNR_REPO)/syn/pnr/corner_report.tcl
