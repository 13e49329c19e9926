#!/usr/bin/env bash
# Accepted throughput of each seed run and its spread per build: throughput_seeds.sh TARGET RUN...
set -u

target=$1
shift
failed=0

for build in small large; do
  figures=()
  echo "throughput, $build build, flits per node per cycle against at least $target:"

  for run in "$@"; do
    case $run in
      throughput_seed_${build}_*) ;;
      *) continue ;;
    esac
    seed=${run##*_}
    log=build/tests/$run.log
    status=$(cat "build/tests/$run.status" 2>/dev/null || echo "no status")
    figure=$(sed -n 's/.*refused at the sources [0-9.]*, accepted \([0-9.]*\) flits per node per cycle.*/\1/p' \
      "$log" 2>/dev/null | tail -n 1)
    window=$(sed -n 's/.*over the window of \([0-9]*\) cycles.*/\1/p' "$log" 2>/dev/null | tail -n 1)

    # A run without its figure, or one that failed for any reason, fails the target
    if [ -z "$figure" ]; then
      echo "  seed $seed: no figure in $log, run $status"
      failed=1
      continue
    fi
    figures+=("$figure")
    verdict=$(awk -v figure="$figure" -v target="$target" 'BEGIN { print (figure < target) ? "below" : "met" }')
    echo "  seed $seed: $figure over $window cycles, $verdict, run $status"
    if [ "$verdict" != met ] || [ "$status" != pass ]; then
      failed=1
    fi
  done

  if [ "${#figures[@]}" -eq 0 ]; then
    echo "  no figure"
    failed=1
    continue
  fi
  printf '%s\n' "${figures[@]}" | sort -n | awk -v target="$target" '
    { value[NR] = $1; if ($1 < target) below++ }
    END {
      middle = (NR % 2) ? value[(NR + 1) / 2] : (value[NR / 2] + value[NR / 2 + 1]) / 2
      printf "  least %.3f, median %.3f, greatest %.3f, %d of %d seeds below %s\n",
        value[1], middle, value[NR], below, NR, target
    }'
done

if [ "$failed" -ne 0 ]; then
  echo "throughput_seeds: FAIL"
  exit 1
fi
echo "throughput_seeds: PASS"
