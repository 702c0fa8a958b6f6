#!/bin/sh
# =============================================================================
# macro_summary.sh : macro counts by kind, instance and RAM
# =============================================================================

dir=$1
name=$(basename "$dir")
cells=$dir/cells.rpt
netlist=$dir/netlist.v

if [ ! -f "$cells" ] || [ ! -f "$netlist" ]; then
  echo "$name: cells.rpt or netlist.v missing, no macro count" >&2
  exit 1
fi

# Totals by kind from the cell report
kinds=$(awk '$3 ~ /^fake(ram|regfile)/ { printf "%s%s %s", sep, $3, $1; sep = ", " }' "$cells")
total=$(awk '$3 ~ /^fake(ram|regfile)/ { n += $1 } END { print n + 0 }' "$cells")

# Macro instances of the netlist, named by the RAM wrapper above them
awk '$1 ~ /^fake(ram|regfile)/ {
       path = $2; sub(/^\\/, "", path); sub(/\.g_macro\..*/, "", path)
       print $1, path
     }' "$netlist" | sort | uniq -c | sort -k3 > "$dir/macros.txt"
listed=$(awk '{ n += $1 } END { print n + 0 }' "$dir/macros.txt")

# Both counts come from one run, so a difference means a line was not parsed
if [ "$listed" -ne "$total" ]; then
  echo "$name: $total macros in cells.rpt but $listed in netlist.v" >&2
  exit 1
fi

# The units under u_align_path count on their own
units=$(awk '{ split($3, part, "."); unit = part[1]
               if (unit == "u_align_path") unit = unit "." part[2]
               n[unit] += $1 }
             END { for (u in n) printf "%s %d\n", u, n[u] }' "$dir/macros.txt" \
        | sort | awk '{ printf "%s%s %s", sep, $1, $2; sep = ", " }')

printf '%s: macros %s (%s)\n' "$name" "$total" "${kinds:-none}"
[ "$total" -eq 0 ] || printf '%s: macros by instance: %s\n' "$name" "$units"
