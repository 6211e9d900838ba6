# ============================================================================
# pnr.mk : the router under the OpenROAD flow scripts
# ============================================================================

# The flow scripts run the router in place of openroad; it takes the same
# commands and variables.
PNR_EXE := $(shell command -v laypnr)
