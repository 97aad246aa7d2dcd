# Layout of one unit on ASAP7 (DESIGN_CONFIG of the stock flow)

LAYOUT_DIR     := $(dir $(lastword $(MAKEFILE_LIST)))
LAYOUT_UNIT    ?= hsk_guard
LAYOUT_NETLIST ?= $(LAYOUT_DIR)../../build/pnr/$(LAYOUT_UNIT)/synth/$(LAYOUT_UNIT).v

# The constraints read the unit's name to tell block inputs from inputs of other units
export LAYOUT_UNIT

export PLATFORM        = asap7
export DESIGN_NAME     = $(LAYOUT_UNIT)
export DESIGN_NICKNAME = $(LAYOUT_UNIT)

# Netlist and constraints
export SYNTH_NETLIST_FILES = $(abspath $(LAYOUT_NETLIST))
export SDC_FILE            = $(abspath $(LAYOUT_DIR)hsk_layout.sdc)

# RAM macros
export ADDITIONAL_LEFS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/lef/fakeram7_*.lef)) \
                         $(FLOW_HOME)/platforms/asap7/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_*.lib)) \
                         $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(abspath $(LAYOUT_DIR)macro_place.tcl)

# Slow corner for repair, fast corner for hold
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60

# Repair every failing endpoint, and leave hold a little margin at the fast corner
export TNS_END_PERCENT   = 100
export HOLD_SLACK_MARGIN = 10

# Ingress addresses its write-data macros straight from its ports, across the core. On the worst of
# those wires the routed parasitics left 17 ps less hold than global routing had estimated, so the
# repair after global routing keeps 40 ps of hold margin in ingress. The earlier repairs keep 10 ps.
# Hold padding on the inputs also lands on nets that fan out to long paths, and one of those lost
# 3 ps of setup to the routed wires, so the same repair keeps 20 ps of setup margin in ingress.
ifeq ($(LAYOUT_UNIT),hsk_ingress)
export PRE_GLOBAL_ROUTE_TCL = $(abspath $(LAYOUT_DIR)grt_margins.tcl)
endif

# rx has 24 macros. In a square core they stand in two columns a side, and the data buses of each
# outer column, 256 bits a macro, must cross the inner one: global routing needed about 1.5 times
# the tracks there, and with wider channels the router still left over 200 violations on wires
# over the inner macros. rx therefore gets a tall core with one column a side, its banks balanced
# over the two sides, so that every macro faces the logic directly. Cells packed against the pin
# faces then left the router 782 violations there, so a placement blockage keeps 8 um free in front
# of the pins and placement is less dense. The narrow register files stood flush with the edge, in a
# notch 25 um deep between wide macros, where the router left 600 violations at their pins, so the
# pin faces of a column are aligned. A pin behind a column reaches the logic only across the
# macros, so the MAC RX pins are placed on the top edge and the clock pin halfway up the left edge
# (rx_pins.tcl).
ifeq ($(LAYOUT_UNIT),hsk_rx)
export MACRO_SIDES       = balanced
export MACRO_FACE_ALIGN  = 1
export MACRO_PIN_KEEPOUT = 8
export CORE_UTILIZATION  = 30
export CORE_ASPECT_RATIO = 3.3
export PLACE_DENSITY     = 0.50
export PRE_IO_PLACEMENT_TCL = $(abspath $(LAYOUT_DIR)rx_pins.tcl)
endif

# tx decides its readies to the shaper, the target and ingress in the cycle of the offer. The pin
# placer spread the inputs of those paths over three edges and put the readies behind the right
# macro column, so tx keeps them in one group on the top edge (tx_pins.tcl).
ifeq ($(LAYOUT_UNIT),hsk_tx)
export PRE_IO_PLACEMENT_TCL = $(abspath $(LAYOUT_DIR)tx_pins.tcl)
endif

# The target, the largest unit with 44 macros, left 15,242 violations on wires over its read
# buffer's macros at 40% utilization once its marks of old frames were added, the same in two runs,
# so it gets a larger core. In that core the routed wires left the write data of its response data
# buffer up to 18 ps less hold at BC than the repair had estimated, so its repairs keep 30 ps of
# hold margin.
ifeq ($(LAYOUT_UNIT),hsk_target)
export CORE_UTILIZATION = 35
export HOLD_SLACK_MARGIN = 30
endif

# Per-corner slack for the report check
export POST_FINAL_REPORT_TCL = $(abspath $(LAYOUT_DIR)corner_slack.tcl)
