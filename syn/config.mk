# Layout of one Ikaite-RC block in ASAP7 from its synthesized netlist
# The make target sets IKR_BLOCK, IKR_NETLIST and IKR_SYN_DIR.

export PLATFORM         = asap7
export DESIGN_NAME      = $(IKR_BLOCK)
export DESIGN_NICKNAME  = $(IKR_BLOCK)

# Netlist from synthesis
export VERILOG_FILES       = $(IKR_NETLIST)
export SYNTH_NETLIST_FILES = $(IKR_NETLIST)
export SDC_FILE            = $(IKR_SYN_DIR)/ikr.sdc

# RAM macros
IKR_MACROS = fakeregfile_64x64 fakeregfile_32x46 fakeram7_256x256 fakeram7_64x256
export ADDITIONAL_LEFS  = $(foreach macro,$(IKR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(IKR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*

# The register-file macros are 8 um wide with over 200 M4 pins along one long side, so each
# side gets a channel for the pin escapes; with 2 um the router was left with about 4,000
# M4 spacing and short violations.
export MACRO_PLACE_HALO = 6 2
export POST_MACRO_PLACE_TCL = $(IKR_SYN_DIR)/ikr_macro_snap.tcl

# Slow and fast corners
# The flow reads the slow corner, and ikr_scenes.tcl adds the fast one, each in a timing mode of
# its own, after the constraints at every step. CORNERS stays unset, because the flow's corners
# share one mode.
export CORNER       = WC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export LAYER_PARASITICS_FILE = $(IKR_SYN_DIR)/ikr_scenes.tcl

# Pins
# The smallest units have more port bits than their die edge holds at every second track, so
# pins take every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Floorplan and placement
export CORE_UTILIZATION ?= 25
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.55

# Timing repair
# Hold is repaired with a small margin, because the fast corner has little clock-to-output delay
# to spare on the short macro and port paths.
export HOLD_SLACK_MARGIN  = 20
export SETUP_SLACK_MARGIN = 0
export TNS_END_PERCENT    = 100
