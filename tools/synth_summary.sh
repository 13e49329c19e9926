#!/usr/bin/env bash
# Summary of the reports of tools/synth.tcl: tools/synth_summary.sh OUT_DIR BUILD
set -u
dir=$1
build=$2
failed=0

fail() {
  echo "FAIL: $*"
  failed=1
}

for section in synth.log results.rpt area.rpt cells.rpt memories.rpt ends.rpt crossings.rpt live.rpt; do
  [[ -s $dir/$section ]] || fail "section $section is missing or empty"
done
clock_reports=("$dir"/clock_*.rpt)
[[ -e ${clock_reports[0]} ]] || fail "no clock report"
[[ $failed -eq 0 ]] || exit 1

# A pin or register name to its unit: node, then the instances below the tile
# or router, generate scopes and the register itself left out
unit_awk='
function unit(name,   parts, count, i, node, path) {
  sub(/\/[A-Za-z0-9_]+$/, "", name)
  if (name !~ /\./) {
    sub(/\[[0-9]+\]$/, "", name)
    return "port " name
  }
  count = split(name, parts, /[.\/]/)
  node = ""
  path = ""
  for (i = 1; i < count; i++) {
    if (parts[i] ~ /^g_(tile|node)\[[0-9]+\]$/) {
      node = parts[i]
      gsub(/[^0-9]/, "", node)
    } else if (parts[i] ~ /^u_/ && parts[i] !~ /^u_(noc|tile|mesh|router)$/) {
      path = path (path == "" ? "" : ".") substr(parts[i], 3)
    }
  }
  if (path == "") path = "top"
  return (node == "" ? "" : "node " node " ") path
}'

# Registers and area per unit of node 0's tile and router. Register names keep
# their hierarchy, the other cells do not, so only register area is per unit.
units_awk='
FNR == NR {
  if (NF == 3 && $1 ~ /^[0-9]+$/ && $1 > 0) cell_area[$3] = $2 / $1
  next
}
/^module gx_lint_noc\(/ { in_top = 1 }
in_top && /\\u_noc\.g_tile\[0\]\.u_tile / { want[$1] = "tile" }
in_top && /\\u_noc\.u_mesh\.g_node\[0\]\.u_router / { want[$1] = "router" }
/^module / {
  name = $2
  sub(/\(.*/, "", name)
  module_of[++modules] = name
  current = name
  next
}
/^endmodule/ { current = ""; next }
current != "" && ($1 in cell_area) {
  cell = $1
  inst = $2
  sub(/^\\/, "", inst)
  area[current] += cell_area[cell]
  if (cell !~ /^(DFF|DHL|DLL|SDF)/) next
  path = inst
  sub(/\$.*$/, "", path)
  array = path
  sub(/\[[0-9]+\]$/, "", array)
  count = split(path, parts, ".")
  unit = ""
  depth = 0
  for (i = 1; i < count && depth < 2; i++) {
    if (parts[i] ~ /^u_/) {
      unit = unit (unit == "" ? "" : ".") substr(parts[i], 3)
      depth++
    }
  }
  if (unit == "") unit = "top"
  key = current SUBSEP unit
  regs[key]++
  reg_area[key] += cell_area[cell]
  bits[current SUBSEP array]++
}
END {
  printf "%-8s %-24s %10s %14s\n", "block", "unit (largest 12)", "registers", "register um2"
  for (m = 1; m <= modules; m++) {
    name = module_of[m]
    if (!(name in want)) continue
    block = want[name]
    for (key in regs) {
      split(key, k, SUBSEP)
      if (k[1] == name) printf "%-8s %-24s %10d %14.1f\n", block, k[2], regs[key], reg_area[key] | "sort -k3,3nr | head -n 12"
    }
    close("sort -k3,3nr | head -n 12")
    printf "%-8s %-24s %10s %14.1f  (all cells)\n", block, "total", "", area[name]
  }
  printf "\nflop arrays above 4096 bits in those blocks\n"
  found = 0
  for (key in bits) {
    split(key, k, SUBSEP)
    if ((k[1] in want) && bits[key] > 4096) {
      printf "%-8s %-50s %8d bits\n", want[k[1]], k[2], bits[key]
      found = 1
    }
  }
  if (!found) print "none"
}
'

summary=$dir/summary.txt
{
  echo "Synthesis of the $build build, slow corner"
  echo

  # Totals
  awk '
    $1 == "cells" { cells = $2 }
    $1 == "registers" { registers = $2 }
    $1 == "area" { area = $2 }
    END {
      if (cells == "" || registers == "" || area == "") exit 1
      printf "%-28s %s\n%-28s %s\n%-28s %s um2\n", "cells", cells, "registers", registers, \
        "area, macros included", area
    }' "$dir/results.rpt" || fail "results.rpt unparsed"
  awk '
    $3 ~ /^fakeregfile_/ { count[$3] += $1; total += $1 }
    END {
      printf "%-28s %d", "macros", total
      for (name in count) printf " (%s %d)", name, count[name]
      printf "\n"
    }' "$dir/cells.rpt"
  grep -q 'cells$' "$dir/cells.rpt" || fail "cells.rpt unparsed"
  echo

  # Worst setup slack per clock, from the timing report and the layout estimate
  printf "%-16s %12s\n" "clock" "WNS (ps)"
  for report in "${clock_reports[@]}"; do
    clock=$(basename "$report" .rpt)
    clock=${clock#clock_}
    slack=$(sed -n 's/^Endpoint .*, slack \(-\?[0-9.]*\), from .*/\1/p' "$report" | head -1)
    if [[ -z $slack ]]; then
      fail "no timed path into clock $clock"
      continue
    fi
    printf "%-16s %12.1f\n" "$clock" "$slack"
    awk -v slack="$slack" 'BEGIN { exit !(slack < 0) }' && fail "clock $clock misses by $slack ps"
  done
  # Gray-pointer and FIFO entry crossings under their maximum delay
  crossing=$(sed -n 's/^Endpoint .*, slack \(-\?[0-9.]*\), from .*/\1/p' "$dir/crossings.rpt" | sort -g | head -1)
  if [[ $(grep -c '^Endpoint ' "$dir/crossings.rpt") -ne 4 ]]; then
    fail "crossings.rpt lacks one of its four crossings"
  else
    printf "%-16s %12.1f\n" "crossings" "$crossing"
    awk -v slack="$crossing" 'BEGIN { exit !(slack < 0) }' && fail "a clock crossing misses by $crossing ps"
  fi
  # Paths from the falling-edge reset samples, half a cycle long
  live=$(sed -n 's/^Endpoint .*, slack \(-\?[0-9.]*\), from .*/\1/p' "$dir/live.rpt" | sort -g | head -1)
  if [[ -z $live ]]; then
    fail "live.rpt has no path from a reset sample"
  else
    printf "%-16s %12.1f\n" "from live" "$live"
  fi
  estimate=$(grep -o '\[FLOW-040\].*' "$dir/synth.log" | head -1)
  if [[ -z $estimate ]]; then
    fail "no layout estimate in synth.log"
  elif [[ $estimate == *missed* ]]; then
    fail "layout estimate: ${estimate#\[FLOW-040\] }"
  else
    echo "layout estimate: ${estimate#\[FLOW-040\] }"
  fi
  echo

  # Ten worst endpoints
  printf "%-10s  %-36s  %-36s  %s\n" "slack (ps)" "start unit" "end unit" "end point"
  awk "$unit_awk"'
    /^Endpoint / {
      line = $0
      sub(/^Endpoint /, "", line)
      end = line; sub(/, slack .*/, "", end)
      slack = line; sub(/.*, slack /, "", slack); sub(/,.*/, "", slack)
      start = line; sub(/.*, from /, "", start)
      printf "%10.1f  %-36s  %-36s  %s\n", slack, unit(start), unit(end), end
      count++
    }
    END { exit count < 1 }' "$dir/ends.rpt" || fail "ends.rpt unparsed"
  echo

  # Registers per unit
  netlist=$dir/gx_noc_$build.v
  if [[ ! -s $netlist ]]; then
    fail "netlist $netlist is missing"
  else
    units=$(awk "$units_awk" "$dir/cells.rpt" "$netlist")
    if ! grep -q '^tile .*total' <<<"$units" || ! grep -q '^router .*total' <<<"$units"; then
      fail "no tile or router found in the netlist"
    fi
    echo "$units"
  fi
} | tee "$summary"

grep -q '^FAIL' "$summary" && failed=1
exit $failed
