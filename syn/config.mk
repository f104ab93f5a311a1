# =============================================================================
# config.mk : OpenROAD flow settings for the layout build
# =============================================================================

OSD_ROOT     := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
OSD_PNR_UNIT ?= osd_regfile

export PLATFORM = asap7

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
# Blocks in the order make pnr lays them out. A unit past what the flow can
# route here is split: each of its lane modules is laid out as a block of its
# own, ahead of the unit, and the unit's remaining logic places the routed
# lane blocks as macros.
OSD_PNR_LANES_osd_demapper   = osd_demapper_lane
OSD_PNR_LANES_osd_timing     = osd_timing_farrow_lane osd_timing_line_lane
OSD_PNR_LANES_osd_stokes     = osd_stokes_lane
OSD_PNR_LANES_osd_frontend   = osd_fe_deskew_lane osd_fe_iq_lane
OSD_PNR_LANES_osd_freq       = osd_freq_nco_lane osd_freq_lane
OSD_PNR_LANES_osd_carrier    = osd_car_bps_lane osd_car_err_lane osd_car_vv_lane osd_car_derot_lane \
                               osd_car_sync_lane
OSD_PNR_LANES_osd_mimo       = osd_mimo_lane
OSD_PNR_LANES_osd_tap_update = osd_tap_grad_lane

OSD_PNR_UNITS       = osd_regfile osd_burst_seq osd_monitor osd_demapper osd_timing osd_stokes \
                      osd_frontend osd_freq osd_carrier osd_mimo osd_tap_update
OSD_PNR_BLOCKS      = $(foreach u,$(OSD_PNR_UNITS),$(OSD_PNR_LANES_$(u)) $(u))
OSD_PNR_LANE_BLOCKS = $(foreach u,$(OSD_PNR_UNITS),$(OSD_PNR_LANES_$(u)))
OSD_PNR_LANES       = $(OSD_PNR_LANES_$(OSD_PNR_UNIT))

# The flow synthesizes one block as its own top. A unit with interface ports
# is laid out through its flat-port wrapper in this folder (osd_pnr_<name>).
OSD_PNR_WRAPPER = $(OSD_ROOT)/syn/osd_pnr_$(patsubst osd_%,%,$(OSD_PNR_UNIT)).sv

ifneq ($(wildcard $(OSD_PNR_WRAPPER)),)
export DESIGN_NAME = $(basename $(notdir $(OSD_PNR_WRAPPER)))
else
export DESIGN_NAME = $(OSD_PNR_UNIT)
endif

export DESIGN_NICKNAME    = $(DESIGN_NAME)
export VERILOG_FILES      = $(addprefix $(OSD_ROOT)/,$(filter %.sv %.v,$(shell cat $(OSD_ROOT)/rtl/osd.f))) \
                            $(wildcard $(OSD_PNR_WRAPPER))
export VERILOG_DEFINES    = -D OSD_RAM_MACROS
export VERILOG_TOP_PARAMS = P 8
export SDC_FILE           = $(OSD_ROOT)/syn/constraint.sdc

# slack per corner and unrouted nets, read by scripts/osd_pnr_report.py
export POST_FINAL_REPORT_TCL = $(OSD_ROOT)/syn/osd_pnr_signoff.tcl

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# RAM macros
# -----------------------------------------------------------------------------
OSD_MACROS = fakeram7_256x32 fakeram7_128x64 fakeram7_64x256 fakeram7_256x256 \
             fakeram7_2048x39 fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS  = $(foreach m,$(OSD_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(OSD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# -----------------------------------------------------------------------------
# I/O pins
# -----------------------------------------------------------------------------
export PRE_IO_PLACEMENT_TCL = $(OSD_ROOT)/syn/osd_pnr_pins.tcl

# -----------------------------------------------------------------------------
# Hold repair cells
# -----------------------------------------------------------------------------
# The platform bars every cell named xp, which includes its hold buffers
# (HB1xp67 to HB4xp67). The same cells stay barred here by name, except the
# hold buffers, because BUFx2 chains on the input ports ran into the
# resizer's buffer limit. The override keeps the platform from setting the
# list again.
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp33_ASAP7* *xp5_ASAP7* *xp25_ASAP7* \
                                 *xp75_ASAP7* *xp2_ASAP7* *31xp67_ASAP7* INVxp67_ASAP7* \
                                 NAND2xp67_ASAP7* NOR2xp67_ASAP7* SDF* ICG*

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION = 40
export CORE_MARGIN      = 2
export PLACE_DENSITY    = 0.55

# -----------------------------------------------------------------------------
# Lane blocks
# -----------------------------------------------------------------------------
# A split unit reads its lane modules as black boxes and places the abstract
# LEF and per-corner timing models that each lane block's run wrote with
# generate_abstract.
OSD_PNR_LANE_RESULTS = $(WORK_HOME)/results/$(PLATFORM)/$(1)/base/$(1)

export SYNTH_BLACKBOXES = $(OSD_PNR_LANES)
export ADDITIONAL_LEFS += $(foreach b,$(OSD_PNR_LANES),$(call OSD_PNR_LANE_RESULTS,$(b)).lef)
export WC_LIB_FILES    += $(foreach b,$(OSD_PNR_LANES),$(call OSD_PNR_LANE_RESULTS,$(b))_WC.lib)
export BC_LIB_FILES    += $(foreach b,$(OSD_PNR_LANES),$(call OSD_PNR_LANE_RESULTS,$(b))_BC.lib)

# A lane block routes up to M5 and brings its power out on M5, and the unit
# runs its M6 straps over the lane macros and connects them there.
ifneq ($(filter $(OSD_PNR_UNIT),$(OSD_PNR_LANE_BLOCKS)),)
export PDN_TCL           = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
endif

ifneq ($(OSD_PNR_LANES),)
export PDN_TCL                = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl
export SYNTH_CANONICALIZE_TCL = $(OSD_ROOT)/syn/osd_lane_blackbox.tcl
endif
