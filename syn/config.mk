# =============================================================================
# config.mk : OpenROAD flow settings for every block
# =============================================================================

# The top (DESIGN_NAME) and its sources (SPB_FILES) come from syn/flow.sh.
ifeq ($(strip $(DESIGN_NAME)),)
  $(error DESIGN_NAME is not set)
endif
ifeq ($(strip $(SPB_FILES)),)
  $(error SPB_FILES is not set)
endif

SPB_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export PLATFORM        = asap7
export VERILOG_FILES   = $(SPB_FILES)
export VERILOG_DEFINES = -D SPB_SYNTH_MACROS
export SDC_FILE        = $(SPB_SYN_DIR)/constraint.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# The netlist is flattened, except for modules that carry the keep_hierarchy
# attribute in the RTL (the check engine spb_ecn). Their instances stay
# modules of their own in the synthesized netlist.

# The platform adder map is left out, so adders go through the generic mapping.
export ADDER_MAP_FILE =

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
# Every fakeram7 macro that spb_ram can choose and every fakeregfile macro
# that spb_ram_1r1w can choose. The macros carry one timing view, which serves
# both corners.
SPB_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 \
             fakeram7_256x34 fakeram7_256x32 fakeram7_128x64 \
             fakeram7_64x28 fakeram7_64x25 fakeram7_64x21 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach macro,$(SPB_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(SPB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60
