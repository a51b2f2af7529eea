# Layout of one unit on ASAP7. The unit's name, top, netlist, macros, cell
# count, area and port bits come from the environment of the run (PNR_UNIT,
# PNR_TOP, PNR_NETLIST, PNR_MACROS, PNR_CELLS, PNR_AREA, PNR_PORTS).
export PLATFORM        = asap7
export DESIGN_NAME     = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_UNIT)

export VERILOG_FILES       = $(PNR_NETLIST)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(ROOT)/syn/constraints.sdc

# CORNERS
# Each corner is timed in its own scene and mode (scenes.tcl), because the port
# budgets take a different insertion delay at each corner. CORNERS stays unset,
# so that every stage reads the libraries of both corners together, the slow
# ones first. A cell links to the first library that has it, and the fast
# libraries give some XOR and XNOR cells an arc that the slow ones lack, which
# the slow scene would otherwise time with fast tables. Repair and sign-off
# time both scenes.
export CORNER       = WC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
override export LIB_FILES = $(WC_NLDM_LIB_FILES) $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export LAYER_PARASITICS_FILE = $(ROOT)/syn/pnr/scenes.tcl

# MACROS
# The platform has one Liberty view of each fakeram and fakeregfile macro, and
# both corners take it.
export ADDITIONAL_LEFS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*

# The register files carry about 200 pins along one M4 edge. Packed by the
# macro placer they never routed clean, so they are placed by hand in columns
# of back-to-back pairs with every pin edge facing a channel (macro_place.tcl).
# Rows and cells keep 5 um off the macros, which leaves the channel's middle
# for cells that drive the pins.
export MACRO_PLACEMENT_TCL = $(ROOT)/syn/pnr/macro_place.tcl
export PNR_MACRO_CHANNEL  ?= 24
export MACRO_PLACE_HALO    = 5 5
export MACRO_ROWS_HALO_X   = 5
export MACRO_ROWS_HALO_Y   = 2

# DIE AND DENSITY
# The die follows the netlist's area (PNR_AREA, macros included). Larger units
# carry more registers and long nets to the macros, so they get a looser core
# and a lower density.
size_class = $(shell n=$(PNR_CELLS); \
  if [ -z "$$n" ]; then echo none; \
  elif [ $$n -lt 20000 ]; then echo small; \
  elif [ $$n -lt 60000 ]; then echo medium; \
  else echo large; fi)
ifeq ($(size_class),small)
utilization = 50
export PLACE_DENSITY = 0.62
else ifeq ($(size_class),medium)
utilization = 45
export PLACE_DENSITY = 0.58
else ifeq ($(size_class),large)
utilization = 40
export PLACE_DENSITY = 0.55
else
$(error PNR_CELLS is not set)
endif

# A unit with very wide ports (the register block has some 10,000 port bits)
# is sized by its pins instead. The pin placer fits about ten pins per um of
# perimeter, and we keep a tenth spare.
pin_side  = $(shell awk -v ports=$(PNR_PORTS) 'BEGIN { printf "%d", ports / 37 + 1 }')
area_side = $(shell awk -v area=$(PNR_AREA) -v share=$(utilization) \
  'BEGIN { printf "%d", sqrt(area * 100 / share) + 1 }')
ifeq ($(shell [ $(pin_side) -gt $(area_side) ] && echo pins),pins)
die_side = $(shell echo $$(( $(pin_side) + 4 )))
export DIE_AREA  = 0 0 $(die_side) $(die_side)
export CORE_AREA = 2 2 $(shell echo $$(( $(die_side) - 2 ))) $(shell echo $$(( $(die_side) - 2 )))
else
export CORE_UTILIZATION = $(utilization)
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2

# TIMING
# Hold binds at the fast corner, on registered outputs above all, where the
# neighbour captures at up to 207 ps. The repair aims 10 ps past every hold
# check, and 50 ps further on registered outputs (scenes.tcl), because the
# extracted wires after routing took up to 31 ps off such paths in the small
# units and 50 ps in the loader against the estimate after global routing.
export HOLD_SLACK_MARGIN  = 10
export PORT_HOLD_MARGIN   = 50
export SETUP_SLACK_MARGIN = 0
export TNS_END_PERCENT    = 100

export POST_CTS_TCL = $(ROOT)/syn/pnr/post_cts.tcl

# SIGN-OFF REPORT
export POST_FINAL_REPORT_TCL = $(ROOT)/syn/pnr/signoff.tcl
