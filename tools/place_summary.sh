#!/bin/sh
# =============================================================================
# place_summary.sh : one line of placed slack and worst path
# =============================================================================

dir=$1

if [ ! -s "$dir/place_timing.rpt" ]; then
  echo "$(basename "$dir"): no placed timing report" >&2
  exit 1
fi

# The report holds one path per group, so the worst is picked by its slack
awk -v name="$(basename "$dir")" '
  /^Startpoint:/ { start = $2 }
  /^Endpoint:/   { end = $2 }
  /slack \(/     { if (!seen || $1 + 0 < worst) { worst = $1 + 0; ws = start; we = end; seen = 1 } }
  END {
    if (seen) printf "%s: placed worst slack %.2f ps, path %s -> %s\n", name, worst, ws, we
    else { printf "%s: no slack in the placed timing report\n", name; exit 1 }
  }' "$dir/place_timing.rpt" || exit 1

# Recovery, removal and crossing lines of the placement check. A check with
# no timed path, or a report without them, fails the target.
async=$dir/place_async.rpt
if [ ! -s "$async" ]; then
  echo "$(basename "$dir"): no recovery and crossing report" >&2
  exit 1
fi
sed 's/^/  /' "$async"
if grep -vx 'crossing none' "$async" | grep -q ' none$'; then
  echo "$(basename "$dir"): a recovery, removal or crossing check found no timed path" >&2
  exit 1
fi
for check in recovery removal; do
  grep -q "^$check " "$async" || { echo "$(basename "$dir"): no $check line" >&2; exit 1; }
done
grep -q '^crossing ' "$async" || { echo "$(basename "$dir"): no crossing line" >&2; exit 1; }
