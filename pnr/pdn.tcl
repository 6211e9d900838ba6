# ============================================================================
# pdn.tcl : power grid of the core and the SRAM macros
# ============================================================================

source $::env(PLATFORM_DIR)/pdn.tcl

# ----------------------------------------------------------------------------
# Macro grid
# ----------------------------------------------------------------------------

# The macros bring VDD!, VDDARRAY! and VSS! up on Metal4. Metal5 stripes over
# each macro join them to the core grid on TopMetal1.
add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

define_pdn_grid -name {macro} -voltage_domains {CORE} -macro \
  -cells {RM_IHPSG13_2P_256x32_c2_bm_bist} -halo {2.0 2.0 2.0 2.0} -grid_over_boundary
add_pdn_stripe -grid {macro} -layer {Metal5} -width {2.0} -pitch {20.0} -offset {5.0}
add_pdn_connect -grid {macro} -layers {Metal4 Metal5}
add_pdn_connect -grid {macro} -layers {Metal5 TopMetal1}
