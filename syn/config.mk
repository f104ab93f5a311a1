# =============================================================================
# config.mk : OpenROAD flow settings for the layout build
# =============================================================================

OSD_ROOT     := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
OSD_PNR_UNIT ?= osd_regfile

export PLATFORM = asap7

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
# The flow synthesizes one unit as its own top. A unit with interface ports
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
