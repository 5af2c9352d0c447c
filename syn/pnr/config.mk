# Churu-XBAR unit layout on ASAP7

# Unit settings come from run.sh
export PLATFORM = asap7
export DESIGN_NAME = $(CHX_TOP)
export DESIGN_NICKNAME = $(CHX_UNIT)
export VERILOG_FILES = $(CHX_FILES)
export VERILOG_TOP_PARAMS = $(CHX_PARAMS)
export SDC_FILE = $(CHX_PNR_DIR)/constraint.sdc

# Front end
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Register files
export ADDITIONAL_LEFS += $(CHX_MACRO_LEFS)
export ADDITIONAL_LIBS += $(CHX_MACRO_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION = $(CHX_UTILIZATION)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = $(CHX_DENSITY)
export PLACE_PINS_ARGS = -min_distance $(CHX_PIN_TRACKS) -min_distance_in_tracks

# Timing repair
export HOLD_SLACK_MARGIN = $(CHX_HOLD_MARGIN)
