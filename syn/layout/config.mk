# Layout of one unit of wme_top in the OpenROAD flow scripts, ASAP7.
# WME_UNIT names the unit and WME_NETLIST its synthesized netlist.
export WME_UNIT ?= wme_cur
export WME_NETLIST ?= $(abspath build/pnr/$(WME_UNIT)/synth/$(WME_UNIT).v)
LAYOUT_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM = asap7
export DESIGN_NAME = $(WME_UNIT)
export DESIGN_NICKNAME = $(WME_UNIT)
export SYNTH_NETLIST_FILES = $(WME_NETLIST)
export SDC_FILE = $(abspath $(LAYOUT_DIR)wme_unit.sdc)

# The SDC times the reset once it is buffered
export WME_LAYOUT = 1

# Corners
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Register-file and RAM macros of the wrappers in rtl/common
MACRO_DIR = $(PLATFORM_DIR)
export ADDITIONAL_LEFS = $(MACRO_DIR)/lef/fakeregfile_128x64.lef \
                         $(MACRO_DIR)/lef/fakeregfile_32x46.lef \
                         $(MACRO_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(MACRO_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                         $(MACRO_DIR)/lib/NLDM/fakeregfile_32x46.lib \
                         $(MACRO_DIR)/lib/NLDM/fakeram7_256x32.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Macros go in columns with their pins facing a channel of cells
export MACRO_PLACEMENT_TCL = $(abspath $(LAYOUT_DIR)macro_columns.tcl)
export WME_MACRO_CHANNEL ?= 20
export WME_MACRO_MARGIN ?= 15

# swm's 112 register files in columns of ten, 4 um apart, left 1,600 overflows
# on M6, the only layer that crosses a column sideways, and the router some
# 17,000 violations. Gaps between the macros of a column let M2 and M4 through.
# agg takes the same gap for its 64.
WME_MACRO_GAP_wme_swm = 12
WME_MACRO_GAP_wme_agg = 12
export WME_MACRO_GAP ?= $(or $(WME_MACRO_GAP_$(WME_UNIT)),4)

# Distance from a macro's pin edge to the next M5 track (see macro_columns.tcl).
# swm's 112 register files route clean at 28 nm, the other units at 4 nm. agg's
# 64 stalled near 6,100 violations at 4 nm, 5,900 of them M4 spacing, so agg takes
# swm's settings.
WME_MACRO_TRACK_GAP_wme_swm = 0.028
WME_MACRO_TRACK_GAP_wme_agg = 0.028
export WME_MACRO_TRACK_GAP ?= $(or $(WME_MACRO_TRACK_GAP_$(WME_UNIT)),0.004)

# Floorplan and placement. Units with far more port bits than cells get a
# lower utilization, so that the die's edge holds every pin (about 18 pins a
# micron of perimeter on the four layers below). bip's ports grew to 13,657 bits
# with the wider search fields, which a die at 22% could not hold (12,116 places).
# ime's 17,120 port bits did not fit the edge of its die at 45% (16,548 places).
CORE_UTILIZATION_wme_cur = 30
CORE_UTILIZATION_wme_bip = 15
CORE_UTILIZATION_wme_ime = 38

# Units with many macros get room for their columns, and the channels between
# them for the cells, without blocking the ports
CORE_UTILIZATION_wme_wdma = 25
CORE_UTILIZATION_wme_mvp = 24
CORE_UTILIZATION_wme_swm = 20
CORE_UTILIZATION_wme_agg = 25

# fme's lanes read 25 plane positions of six views each, so the die gets room for
# those wires
CORE_UTILIZATION_wme_fme = 40

# fme by its submodules. sad keeps the planes of level 0 and the lanes, which read
# its views' planes too. The top's 23,519 port bits, most of them the pins of its
# submodules, need a die of about 360 um a side.
CORE_UTILIZATION_wme_fme_sad_top = 40
CORE_UTILIZATION_wme_fme_top = 10
export CORE_UTILIZATION ?= $(or $(CORE_UTILIZATION_$(WME_UNIT)),45)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON ?= 0.10

# Timing repair aims past zero, because routed wires and the fast corner take
# back a little of what the estimates gave. On the 10-bit fme, whose die is 639 um
# a side, routed wires from result registers to their ports left it 20.8 ps short
# of the clock at the slow corner (42.9 ps in all) with a 20 ps margin, so its
# repair aims 60 ps past zero.
export HOLD_SLACK_MARGIN = 20

# fme's top takes 3,222 input bits from ime and 2,560 from sad straight into
# registers, and the 30 ps hold budget of its ports leaves some 38,000 ends short
# of hold after the clock tree. The repair's cap of 20% of the cells stopped it at
# 24,770 buffers, so the top gets a second repair with a higher cap. The other
# pieces of fme write their planes and registers from ports in the same way.
WME_HOLD_BUFFER_PERCENT_wme_fme_top = 60
WME_HOLD_BUFFER_PERCENT_wme_fme_sad_top = 60
WME_HOLD_BUFFER_PERCENT_wme_fme_views_level1 = 60
WME_HOLD_BUFFER_PERCENT_wme_fme_views_levels23 = 60
WME_HOLD_BUFFER_PERCENT_wme_fme_filter = 60
ifneq ($(WME_HOLD_BUFFER_PERCENT_$(WME_UNIT)),)
export WME_HOLD_BUFFER_PERCENT = $(WME_HOLD_BUFFER_PERCENT_$(WME_UNIT))
export POST_CTS_TCL = $(abspath $(LAYOUT_DIR)hold_repair.tcl)
endif
SETUP_SLACK_MARGIN_wme_fme = 60
SETUP_SLACK_MARGIN_wme_fme_top = 60
SETUP_SLACK_MARGIN_wme_fme_sad_top = 60
export SETUP_SLACK_MARGIN = $(or $(SETUP_SLACK_MARGIN_$(WME_UNIT)),20)

# Hold repair once more after detailed routing, on extracted wires, for the units
# that the estimates of global routing left short. On fme's top the extracted clock
# tree is 40 to 70 ps faster than its estimate, and unevenly so. A register's clock
# moved by up to 36 ps against the reference pin of the port budgets, and 621 output
# ports ended under 10 ps of hold slack. On the ready pass-throughs of cur and bip the
# only hold buffer the repair uses adds about 14 ps at the fast corner and 35 ps at
# the slow one, against 37 to 41 ps of setup slack. With the 20 ps setup margin the
# repairs before routing give that buffer back, so after routing, where the wires no
# longer move, these two units let it spend setup slack down to zero.
WME_ROUTED_HOLD_SETUP_MARGIN_wme_cur = 0
WME_ROUTED_HOLD_SETUP_MARGIN_wme_bip = 0
WME_ROUTED_HOLD_SETUP_MARGIN_wme_fme_top = 60
ifneq ($(WME_ROUTED_HOLD_SETUP_MARGIN_$(WME_UNIT)),)
export WME_ROUTED_HOLD_SETUP_MARGIN = $(WME_ROUTED_HOLD_SETUP_MARGIN_$(WME_UNIT))
# The flow clears HOLD_SLACK_MARGIN before the route step
export WME_ROUTED_HOLD_MARGIN = $(HOLD_SLACK_MARGIN)
export POST_DETAIL_ROUTE_TCL = $(abspath $(LAYOUT_DIR)routed_hold_repair.tcl)
endif

# The job table alone is 4,212 input bits, so pins go on two layers each way.
# Pins on every track of M4 broke the spacing rules, so they keep the default
# of every second track.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
