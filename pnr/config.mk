# Layout of one unit of gsn_top at the layout size, ASAP7, both corners
# GSN_UNIT names the unit and GSN_UNIT_DIR its folder, which holds the
# synthesized netlist in synth/.

export PLATFORM = asap7
export DESIGN_NAME = $(GSN_UNIT)
export DESIGN_NICKNAME = $(GSN_UNIT)

GSN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export SYNTH_NETLIST_FILES = $(GSN_UNIT_DIR)/synth/netlist.v
export SDC_FILE = $(GSN_ROOT)/pnr/gsn_unit_layout.sdc
export GSN_BORDER_BUDGETS = $(GSN_ROOT)/syn/border_budgets.tsv

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros
# Every RAM shape of the project is listed, whether or not the unit holds one.
# They have a single typical Liberty, which stands in at both corners.
GSN_MACROS = $(notdir $(basename $(wildcard $(GSN_ROOT)/syn/models/fake*.v)))
export ADDITIONAL_LEFS = $(GSN_MACROS:%=$(PLATFORM_DIR)/lef/%.lef)
export ADDITIONAL_LIBS = $(GSN_MACROS:%=$(PLATFORM_DIR)/lib/NLDM/%.lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.15

# Timing repair
# Hold is repaired with a small margin at the fast corner, where the ports
# and the short register-to-register paths are closest to it.
export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 0
export TNS_END_PERCENT = 100

# Pins
# The smallest units have more port bits than a die of their size has
# positions for at every second track, so pins may take every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
