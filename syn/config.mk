# =============================================================================
# config.mk : layout settings shared by every block
# =============================================================================

export PLATFORM            = asap7
export SDC_FILE            = $(dir $(DESIGN_CONFIG))bdz.sdc

# Netlist from synthesis, written into the block's work folder
export SYNTH_NETLIST_FILES = $(WORK_HOME)/$(DESIGN_NAME).v
export VERILOG_FILES       = $(SYNTH_NETLIST_FILES)

# =============================================================================
# Macros
# =============================================================================
export GDS_ALLOW_EMPTY     = fake.*
export MACRO_PLACE_HALO    = 8 8

# =============================================================================
# Corners
# =============================================================================
# The kit's macros carry one typical Liberty view, which is used at both
# corners because no slow or fast view exists.
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# =============================================================================
# Floorplan and placement
# =============================================================================
export CORE_UTILIZATION   ?= 40
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY      ?= 0.55
export HOLD_SLACK_MARGIN  ?= 10
