# =============================================================================
# config.mk : OpenROAD flow settings for the layout build
# =============================================================================

OSD_ROOT        := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
OSD_PNR_UNIT    ?=
OSD_PNR_NETLIST ?=

export PLATFORM = asap7

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
# With OSD_PNR_UNIT empty the flow synthesizes osd_top itself. With a unit
# module name it starts from the P = 8 netlist of syn/osd_synth.tcl, in which
# every unit keeps its own module, and places that unit alone.
export VERILOG_FILES      = $(addprefix $(OSD_ROOT)/,$(filter %.sv %.v,$(shell cat $(OSD_ROOT)/rtl/osd.f)))
export VERILOG_DEFINES    = -D OSD_RAM_MACROS
export VERILOG_TOP_PARAMS = P 8
export SDC_FILE           = $(OSD_ROOT)/syn/constraint.sdc

ifeq ($(OSD_PNR_UNIT),)
export DESIGN_NAME     = osd_top
export DESIGN_NICKNAME = osd_top
else
export DESIGN_NAME         = $(OSD_PNR_UNIT)
export DESIGN_NICKNAME     = $(OSD_PNR_UNIT)
export SYNTH_NETLIST_FILES = $(OSD_PNR_NETLIST)
endif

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
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION = 40
export CORE_MARGIN      = 2
export PLACE_DENSITY    = 0.55
