#!/usr/bin/env bash
# Run mutant rows, each on its own copy of the tree: run.sh TABLE [ID...]
set -uo pipefail

table=${1:?usage: run.sh TABLE [ID...]}
shift
wanted=" $* "
limit=${GX_MUTANT_TIMEOUT:-1200}
root=$(pwd)
work=$root/build/mutants
mkdir -p "$work"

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

declare -A baseline=()
declare -A tally=()
rows=0

report() {
  local result=${1%% *}
  echo "$1"
  tally[$result]=$((${tally[$result]:-0} + 1))
  rows=$((rows + 1))
}
# Tabs are whitespace to read, which would merge empty columns
while IFS= read -r row; do
  IFS=$'\x1f' read -r id file line old new test waiver <<<"${row//$'\t'/$'\x1f'}"
  case "$id" in
  '' | '#'*) continue ;;
  esac
  if [ "$wanted" != "  " ] && [[ $wanted != *" $id "* ]]; then
    continue
  fi
  if [ -z "$test" ] || [ "$test" = - ]; then
    report "NOTEST $id no test named for $file:$line"
    continue
  fi

  # The unchanged tree must pass the test first
  if [ -z "${baseline[$test]+set}" ]; then
    copy_tree "$work/baseline-$test"
    baseline[$test]=$(run_test "$work/baseline-$test" "$test")
  fi
  if [ "${baseline[$test]}" != pass ]; then
    report "BASEFAIL $id test-$test gives ${baseline[$test]} without the fault"
    continue
  fi

  # Apply the row where its old text still stands
  dir=$work/$id
  copy_tree "$dir"
  if ! OLD=$old NEW=$new LINE=$line perl -i -ne '
      if ($. == $ENV{LINE}) {
        my ($indent, $text) = /^(\s*)(.*?)\s*$/;
        if ($text eq $ENV{OLD}) { $_ = "$indent$ENV{NEW}\n"; $ENV{APPLIED} = 1; }
        else { $bad = 1; }
      }
      print;
      END { exit(($bad || $. < $ENV{LINE}) ? 1 : 0) }' "$dir/$file" 2>/dev/null; then
    report "GONE $id $file:$line no longer reads '$old'"
    continue
  fi

  case $(run_test "$dir" "$test") in
  fail) report "KILLED $id by test-$test" ;;
  pass)
    if [ -n "$waiver" ]; then
      report "WAIVED $id survives test-$test: $waiver"
    else
      report "SURVIVED $id test-$test passes with $file:$line as '$new'"
    fi
    ;;
  build) report "NOBUILD $id $file:$line as '$new' does not build" ;;
  timeout) report "TIMEOUT $id test-$test timed out (build/mutants/$id/mutant.log)" ;;
  *) report "ERROR $id test-$test gave no result (build/mutants/$id/mutant.log)" ;;
  esac
done <"$table"

if [ "$rows" -eq 0 ]; then
  echo "no mutant rows to run in $table"
  exit 1
fi
for result in "${!tally[@]}"; do
  echo "$result: ${tally[$result]}"
done | sort
[ $((${tally[KILLED]:-0} + ${tally[WAIVED]:-0})) -eq "$rows" ]
