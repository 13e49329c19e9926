#!/usr/bin/env bash
# Merge the coverage data of the Verilator runs and check the totals: report.sh TEST...
set -u -o pipefail

root=build/vl
merged=$root/merged.dat
info=$root/merged.info
threshold=${GX_COVERAGE_THRESHOLD:-90}
missing=()

# One result each for lines and branches, FAIL until the figures are in
mkdir -p build/checks
for kind in lines branches; do
  echo FAIL "coverage-$kind" >"build/checks/coverage-$kind.result"
done
fail_all() {
  echo "coverage: $1"
  for kind in lines branches; do
    echo "FAIL coverage-$kind"
  done
  exit 1
}
data=()
for name in "$@"; do
  if [ -s "$root/coverage/$name.dat" ]; then
    data+=("$root/coverage/$name.dat")
  else
    missing+=("$name")
  fi
done
if [ "${#data[@]}" -eq 0 ]; then
  fail_all "no run left data"
fi

verilator_coverage --write "$merged" "${data[@]}" || fail_all "the data did not merge"
verilator_coverage --write-info "$info" "$merged" || fail_all "no line and branch table from $merged"

# A line counts once however many points it holds. Branches are Verilator's
# points on the arms of if, case and the conditional operator, which it keeps
# apart for each parameter set of a module. Its points on plain statement
# blocks count as lines only.
awk -F'[:,]' '
  function unit(file) {
    if (file ~ /\/gx_rob/) return "rob"
    if (file ~ /\/gx_init/) return "initiator"
    if (file ~ /\/gx_tgt|\/gx_target/) return "target"
    if (file ~ /\/gx_local_link/) return "local_link"
    sub(/^rtl\//, "", file)
    sub(/\/.*/, "", file)
    return file
  }
  function percent(hit, all) { return all ? sprintf("%5.1f%%", 100 * hit / all) : "    -" }
  /^SF:/ { file = $2; name = file ~ /^rtl\// ? unit(file) : ""; split("", seen) }
  name != "" && /^DA:/ { line_unit[file, $2] = name; if ($3 > 0) line_hit[file, $2] = 1 }
  name != "" && /^BRDA:/ && $4 != "block" {
    point = file SUBSEP $2 SUBSEP $3 SUBSEP $4 SUBSEP ++seen[file, $2, $3, $4]
    branch_unit[point] = name
    if ($5 > 0) branch_hit[point] = 1
  }
  END {
    for (key in line_unit) { lines[line_unit[key]]++; if (key in line_hit) lines_hit[line_unit[key]]++ }
    for (key in branch_unit) {
      branches[branch_unit[key]]++
      if (key in branch_hit) branches_hit[branch_unit[key]]++
    }
    if (length(lines) == 0) { print "coverage: no RTL in the data"; exit 1 }
    printf "%-12s %15s %17s\n", "unit", "lines", "branches"
    for (name in lines) order[++count] = name
    for (i = 2; i <= count; i++)
      for (j = i; j > 1 && order[j - 1] > order[j]; j--) {
        swap = order[j]; order[j] = order[j - 1]; order[j - 1] = swap
      }
    for (i = 1; i <= count; i++) {
      name = order[i]
      printf "%-12s %6d/%-6d %s %6d/%-6d %s\n", name, lines_hit[name], lines[name],
        percent(lines_hit[name], lines[name]), branches_hit[name], branches[name],
        percent(branches_hit[name], branches[name])
      total_lines += lines[name]; total_lines_hit += lines_hit[name]
      total_branches += branches[name]; total_branches_hit += branches_hit[name]
    }
    printf "%-12s %6d/%-6d %s %6d/%-6d %s\n", "total", total_lines_hit, total_lines,
      percent(total_lines_hit, total_lines), total_branches_hit, total_branches,
      percent(total_branches_hit, total_branches)
  }' "$info" | tee "$root/coverage.txt" || fail_all "no figures from $info"

echo "coverage: ${#data[@]} runs merged into $merged"
# Modules with no procedural code, and those that no run builds, have no point
absent=$(find rtl -name '*.sv' | sort | while read -r file; do
  grep -qx "SF:$file" "$info" || echo "$file"
done)
if [ -n "$absent" ]; then
  echo "coverage: no coverage point from" $absent
fi
if [ "${#missing[@]}" -gt 0 ]; then
  echo "coverage: no data from ${missing[*]}"
fi

# Totals against the threshold, from the last row of the table
read -r _ lines_hit lines_all branches_hit branches_all < <(awk '$1 == "total" {
  split($2, l, "/"); split($4, b, "/"); print "total", l[1], l[2], b[1], b[2] }' "$root/coverage.txt")
result=0
for kind in lines branches; do
  hit=${kind}_hit
  all=${kind}_all
  if [ -z "${!all:-}" ] || [ "${!all}" -eq 0 ]; then
    echo "coverage: no $kind counted"
    verdict=FAIL
  elif [ $((${!hit} * 100)) -ge $((${!all} * threshold)) ]; then
    verdict=PASS
  else
    verdict=FAIL
  fi
  [ "$verdict" = PASS ] || result=1
  echo "coverage: $kind ${!hit} of ${!all:-0}, threshold $threshold%"
  echo "$verdict coverage-$kind" | tee "build/checks/coverage-$kind.result"
done
[ "${#missing[@]}" -eq 0 ] || result=1
exit "$result"
