#!/usr/bin/env bash
# Run mutant rows, each on its own copy of the tree: run.sh TABLE [ID...]
set -uo pipefail

table=${1:?usage: run.sh TABLE [ID...]}
shift
wanted=" $* "
limit=${GX_MUTANT_TIMEOUT:-1200}
jobs=${GX_MUTANT_JOBS:-$(nproc)}
root=$(pwd)
work=$root/build/mutants
start=$(date +%s)
mkdir -p "$work"
rm -rf "$work/results"
mkdir -p "$work/results"

# Copy of the working tree without build output
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$1" -xf -
}

# Runs make test-TEST in DIR and prints pass, fail, build, timeout or error
run_test() {
  local dir=$1 test=$2 result statuses
  (cd "$dir" && GX_SIM_CHECK_BUILD=1 timeout --kill-after=10 "$limit" \
    make --no-print-directory "test-$test") >"$dir/mutant.log" 2>&1
  result=$?
  statuses=$(cat "$dir"/build/tests/*.status 2>/dev/null)
  if [ "$result" -eq 124 ] || [ "$result" -eq 137 ] || grep -qx timeout <<<"$statuses"; then
    echo timeout
  elif grep -qx build <<<"$statuses"; then
    echo build
  elif [ "$result" -eq 0 ]; then
    echo pass
  elif grep -qx fail <<<"$statuses"; then
    echo fail
  else
    echo error
  fi
}

# Keeps at most GX_MUTANT_JOBS runs going
throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
}

# The unchanged tree must pass each named test first
baseline() {
  local test=$1
  copy_tree "$work/baseline-$test"
  run_test "$work/baseline-$test" "$test" >"$work/baseline-$test.result"
}

# One row on its own copy, its report line in results/ID
mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 reason=$7 proof=$8 dir=$work/$1 base
  local out=$work/results/$id proved='' outcome
  base=$(cat "$work/baseline-$test.result" 2>/dev/null)
  if [ "$base" != pass ]; then
    echo "BASEFAIL $id test-$test gives ${base:-no result} without the fault" >"$out"
    return
  fi

  # Apply the row where its old text still stands
  copy_tree "$dir"
  if ! OLD=$old NEW=$new LINE=$line perl -i -ne '
      if ($. == $ENV{LINE}) {
        my ($indent, $text) = /^(\s*)(.*?)\s*$/;
        if ($text eq $ENV{OLD}) { $_ = "$indent$ENV{NEW}\n"; }
        else { $bad = 1; }
      }
      print;
      END { exit(($bad || $. < $ENV{LINE}) ? 1 : 0) }' "$dir/$file" 2>/dev/null; then
    echo "GONE $id $file:$line no longer reads '$old'" >"$out"
    return
  fi

  # A row that names a proof fails unless the proof passes, whatever its test does
  outcome=$(run_test "$dir" "$test")
  if [ -n "$proof" ]; then
    # shellcheck disable=SC2086
    proved=$(dv/mutants/prove.sh "$id" $proof)
  fi
  if [ -n "$proof" ] && [ "$proved" != proved ]; then
    echo "UNPROVED $id proof '$proof' $proved, test-$test gives $outcome (build/mutants/proofs/$id/proof.log)" >"$out"
    return
  fi

  case $outcome in
  fail) echo "KILLED $id by test-$test" ;;
  pass)
    if [ -n "$proof" ]; then
      echo "PROVED $id survives test-$test, equivalent by '$proof'"
    elif [ -n "$reason" ]; then
      echo "WAIVED $id survives test-$test: $reason"
    else
      echo "SURVIVED $id test-$test passes with $file:$line as '$new'"
    fi
    ;;
  build) echo "NOBUILD $id $file:$line as '$new' does not build" ;;
  timeout) echo "TIMEOUT $id test-$test timed out (build/mutants/$id/mutant.log)" ;;
  *) echo "ERROR $id test-$test gave no result (build/mutants/$id/mutant.log)" ;;
  esac >"$out"
}

# Rows to run. Tabs are whitespace to read, which would merge empty columns.
ids=()
declare -A row=()
declare -A tests=()
while IFS= read -r text; do
  IFS=$'\x1f' read -r id file line old new test reason proof <<<"${text//$'\t'/$'\x1f'}"
  case "$id" in
  '' | '#'*) continue ;;
  esac
  if [ "$wanted" != "  " ] && [[ $wanted != *" $id "* ]]; then
    continue
  fi
  ids+=("$id")
  row[$id]=$text
  if [ -n "$test" ] && [ "$test" != - ]; then
    tests[$test]=1
  fi
done <"$table"
if [ "${#ids[@]}" -eq 0 ]; then
  echo "no mutant rows to run in $table"
  exit 1
fi

for test in "${!tests[@]}"; do
  rm -f "$work/baseline-$test.result"
  throttle
  baseline "$test" &
done
wait

for id in "${ids[@]}"; do
  IFS=$'\x1f' read -r id file line old new test reason proof <<<"${row[$id]//$'\t'/$'\x1f'}"
  if [ -z "$test" ] || [ "$test" = - ]; then
    echo "NOTEST $id no test named for $file:$line" >"$work/results/$id"
    continue
  fi
  throttle
  mutant "$id" "$file" "$line" "$old" "$new" "$test" "$reason" "$proof" &
done
wait

# Report in table order
declare -A tally=()
for id in "${ids[@]}"; do
  if [ -s "$work/results/$id" ]; then
    result=$(cat "$work/results/$id")
  else
    result="ERROR $id left no result"
  fi
  echo "$result"
  kind=${result%% *}
  tally[$kind]=$((${tally[$kind]:-0} + 1))
done
for kind in "${!tally[@]}"; do
  echo "$kind: ${tally[$kind]}"
done | sort

# At most two rows of the whole table may be waived
waived=$(awk -F '\t' '!/^#/ && NF && $7 != "" && $8 == ""' "$table" | wc -l)
waiver_limit=2
if [ "$waived" -gt "$waiver_limit" ]; then
  echo "ERROR waivers: $waived rows of $table are waived, at most $waiver_limit may be"
fi
echo "mutants: ${#ids[@]} rows, ${#tests[@]} baseline tests, $jobs jobs, $(($(date +%s) - start)) s"
[ $((${tally[KILLED]:-0} + ${tally[PROVED]:-0} + ${tally[WAIVED]:-0})) -eq "${#ids[@]}" ] &&
  [ "$waived" -le "$waiver_limit" ]
