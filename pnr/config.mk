# ============================================================================
# config.mk : layout of one build in the OpenROAD flow scripts
# ============================================================================

# PNR_BUILD, PNR_NETLIST and PNR_ROOT come from the project Makefile.
export DESIGN_NAME         = lul_$(PNR_BUILD)
export DESIGN_NICKNAME     = lul_$(PNR_BUILD)
export PLATFORM            = ihp-sg13g2

# netlist of synthesis, constraints shared with synthesis
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_ROOT)/syn/lul.sdc

# ----------------------------------------------------------------------------
# Candidate pool macros
# ----------------------------------------------------------------------------

PNR_SRAM                   = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
PNR_MACRO                  = RM_IHPSG13_2P_256x32_c2_bm_bist

export ADDITIONAL_LEFS      = $(PNR_SRAM)/lef/$(PNR_MACRO).lef
export ADDITIONAL_GDS       = $(PNR_SRAM)/gds/$(PNR_MACRO).gds
export ADDITIONAL_SLOW_LIBS = $(PNR_SRAM)/lib/$(PNR_MACRO)_slow_1p08V_125C.lib
export ADDITIONAL_TYP_LIBS  = $(PNR_SRAM)/lib/$(PNR_MACRO)_typ_1p20V_25C.lib
export ADDITIONAL_FAST_LIBS = $(PNR_SRAM)/lib/$(PNR_MACRO)_fast_1p32V_m55C.lib
export MACRO_PLACE_HALO     = 40 40
# side by side at the foot of the core, pins up
export MACRO_PLACEMENT_TCL  = $(PNR_ROOT)/pnr/macro_place.tcl
export TAPCELL_TCL          = $(PNR_ROOT)/pnr/tapcell.tcl
export PDN_TCL              = $(PNR_ROOT)/pnr/pdn.tcl

# ----------------------------------------------------------------------------
# Floorplan, corners and repair
# ----------------------------------------------------------------------------

export CORNERS              = slow fast
export CORE_UTILIZATION     = 50
export PLACE_DENSITY        = 0.62
# Hold is repaired to a margin of 0.35 ns, because the routed wires and the
# sign-off timer took up to 0.25 ns of hold slack from the data inputs of the
# second pool macro against the estimate of global routing.
export HOLD_SLACK_MARGIN    = 0.35
export TNS_END_PERCENT      = 100
# Setup is repaired to a margin, because the routed wires took up to 0.37 ns
# from the parameter store's scrubber path against the estimates of placement
# and global routing.
export SETUP_SLACK_MARGIN   = 0.4

# Repair slew and load with a margin, because the routed wires to the second
# pool macro add load that the estimate before routing does not see. The
# routed limits are checked by the layout report.
export SLEW_MARGIN          = 30
export CAP_MARGIN           = 30

# Tied macro pins get tie cells of their own and read outputs a buffer after
# global placement, kept apart from the repairs that follow.
export PRE_RESIZE_TCL       = $(PNR_ROOT)/pnr/macro_pins.tcl

# Decap cells break rule M1.b of the kit's sign-off deck, so fill only.
export USE_FILL             = 1
export FILL_CELLS           = sg13g2_fill_1 sg13g2_fill_2
