# ============================================================================
# vcd_window.awk : one window of a dump that holds several
# ============================================================================

# Keeps the header and the stretch from the window-th $dumpvars or $dumpon to
# the next $dumpoff. Its value block becomes the initial $dumpvars, and the
# time line before $dumpoff stays, so the dump ends with its window.

BEGIN {
  header = 1
}

header {
  print
  if ($1 == "$enddefinitions") header = 0
  next
}

/^#/ {
  stamp = $0
}

$1 == "$dumpoff" && on {
  exit
}

on {
  print
  next
}

($1 == "$dumpvars" || $1 == "$dumpon") && ++seen == window {
  on = 1
  if (stamp != "") print stamp
  print "$dumpvars"
}
