#!/bin/sh
# =============================================================================
# synth_summary.sh : one line of cells, slack and worst path
# =============================================================================

dir=$1
log=$dir/synth.log

# Cells and slack by the layout estimate, worst path ends from the same run
cells=$(sed -n 's/.*\[FLOW-040\] \([0-9]*\) cells.*/\1/p' "$log" | tail -n 1)
estimate=$(sed -n 's/.*\[FLOW-040\].* \(met\|missed\) \(with\|by\) \([-0-9.]*\) ps.*/\1 \3/p' "$log" | tail -n 1)
path=$(sed -n 's/.*\[FLOW-046\] the latest path runs from \([^ ]*\) to \([^;]*\);.*/\1 -> \2/p' "$log" | tail -n 1)
sta=$(sed -n 's/^worst slack \([-0-9.]*\)/\1/p' "$dir/slack.rpt" | head -n 1)

# gatesyn only warns of an SDC line that it cannot run (SDC-002), so such a
# line fails the target here
if grep -q 'SDC-002' "$log"; then
  grep 'SDC-002' "$log" | head -n 5 >&2
  echo "$(basename "$dir"): a constraint was not applied" >&2
  exit 1
fi

# A figure that cannot be read fails the target
if [ -z "$cells" ] || [ -z "$estimate" ] || [ -z "$sta" ]; then
  echo "$(basename "$dir"): cells, estimate or slack not found in the synthesis reports" >&2
  exit 1
fi

printf '%s: cells %s, clock %s ps (estimate), worst slack %s ps (ideal clocks), path %s\n' \
  "$(basename "$dir")" "${cells:-?}" "${estimate:-?}" "${sta:-?}" "${path:-?}"
