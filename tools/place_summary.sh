#!/bin/sh
# =============================================================================
# place_summary.sh : one line of placed slack and worst path
# =============================================================================

dir=$1

# The report holds one path per group, so the worst is picked by its slack
awk -v name="$(basename "$dir")" '
  /^Startpoint:/ { start = $2 }
  /^Endpoint:/   { end = $2 }
  /slack \(/     { if (!seen || $1 + 0 < worst) { worst = $1 + 0; ws = start; we = end; seen = 1 } }
  END {
    if (seen) printf "%s: placed worst slack %.2f ps, path %s -> %s\n", name, worst, ws, we
    else printf "%s: placed worst slack ?\n", name
  }' "$dir/place_timing.rpt"
