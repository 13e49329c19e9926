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

for section in synth.log results.rpt area.rpt cells.rpt memories.rpt ends.rpt crossings.rpt; do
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
  if [[ $(grep -c '^Endpoint ' "$dir/crossings.rpt") -ne 3 ]]; then
    fail "crossings.rpt lacks one of its three crossings"
  else
    printf "%-16s %12.1f\n" "crossings" "$crossing"
    awk -v slack="$crossing" 'BEGIN { exit !(slack < 0) }' && fail "a clock crossing misses by $crossing ps"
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
} | tee "$summary"

grep -q '^FAIL' "$summary" && failed=1
exit $failed
