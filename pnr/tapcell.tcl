# ============================================================================
# tapcell.tcl : placement rows cut around the SRAM macros
# ============================================================================

# The kit has no tap or end cap cell, so this step only cuts rows. They stop a
# whole halo short of each macro, which keeps standard cells and fill out of it;
# the macro placer spaces the macros by the halo but leaves the rows whole.
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
cut_rows -halo_width_x $halo_x -halo_width_y $halo_y
