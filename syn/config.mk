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

# The platform adder map is left out, so adders go through the generic
# mapping. The map builds every adder bit from FAx1 and HAxp5, which the
# library has in one drive strength only, so the resizer could not upsize a
# carry chain that misses setup. Generic gates come in several sizes.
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

# The halo keeps standard cells 2 um clear of every macro edge, so the router
# has room to reach the macro pins, which lie on the macro edge.
export MACRO_PLACE_HALO = 2 2

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
# Hold is repaired to 15 ps of slack instead of zero. The flow repairs hold
# before detailed routing, and the routed parasitics took up to 2 ps back on
# short paths into macro data pins (spb_former_write missed fast-corner hold by
# 2.0 ps, and spb_dma and spb_dec_hold passed by 3 to 12 ps).
export HOLD_SLACK_MARGIN = 15

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60

# Lower density
# spb_vn_engine did not finish detailed routing within the layout time limit
# at 40% and 0.60 (6,293 violations after the first pass). At 30% and 0.50 it
# routed clean, from 7,021 violations after the first pass to none after the
# seventh. Whether 40% converges with more time was not tried again.
ifeq ($(DESIGN_NAME),spb_vn_engine)
  export CORE_UTILIZATION = 30
  export PLACE_DENSITY    = 0.50
endif

# Pin-bound units
# syn/flow.sh hands the floorplan the unit's pin count (SPB_PINS) and its
# cell and macro area in um2 (SPB_AREA). Where the pins need more die edge
# than the utilization gives, the die is a square sized from the pins instead.
# The pin placer puts a pin on every second M4 or M5 track (96 nm), and the
# edge is made a quarter longer than the pins need, for the corners and the
# placer's spread.
SPB_PIN_PITCH_UM   = 0.096
SPB_PIN_SPARE      = 1.25
SPB_CORE_MARGIN_UM = 2

ifneq ($(strip $(SPB_PINS)),)
  SPB_DIE_SIDE_UM := $(shell awk -v pins=$(SPB_PINS) -v area=$(SPB_AREA) \
    -v utilization=$(CORE_UTILIZATION) -v pitch=$(SPB_PIN_PITCH_UM) \
    -v spare=$(SPB_PIN_SPARE) -v margin=$(SPB_CORE_MARGIN_UM) \
    'BEGIN { pin_side = pins * pitch * spare / 4; \
             core_side = sqrt(area * 100 / utilization) + 2 * margin; \
             if (pin_side > core_side) printf "%d", pin_side + 1 }')
  ifneq ($(SPB_DIE_SIDE_UM),)
    SPB_CORE_END_UM := $(shell echo $$(($(SPB_DIE_SIDE_UM) - $(SPB_CORE_MARGIN_UM))))
    export CORE_UTILIZATION =
    export DIE_AREA  = 0 0 $(SPB_DIE_SIDE_UM) $(SPB_DIE_SIDE_UM)
    export CORE_AREA = $(SPB_CORE_MARGIN_UM) $(SPB_CORE_MARGIN_UM) $(SPB_CORE_END_UM) $(SPB_CORE_END_UM)
  endif
endif
