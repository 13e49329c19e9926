#!/usr/bin/env bash
# run.sh SBY_FILE OUT_DIR LIMIT_SECONDS: one proof with a wall-clock limit, exit 0 only on the expected status
set -u
sby_file=$1
out_dir=$2
limit=$3
sby_cmd=${FORMAL_SBY:-sby}

# abc stalls on some hosts under a long TMPDIR, so it gets a short one of its own
scratch=$(mktemp -d /tmp/fv.XXXXXX)
rm -f "$out_dir.time" "$out_dir.cpu"
start=$(date +%s)

# The proof runs in a session of its own, so that the limit ends the solvers along with it
TMPDIR=$scratch setsid /usr/bin/time -f '%U %S' -o "$out_dir.cpu" $sby_cmd -f -d "$out_dir" \
  "$sby_file" &
pid=$!
sleep "$limit" &
sleeper=$!
wait -n -p finished "$pid" "$sleeper"
code=$?
stopped=0
if [ "$finished" = "$pid" ]; then
  kill "$sleeper" 2>/dev/null
else
  stopped=1
  kill -TERM -- -"$pid" 2>/dev/null
  sleep 10
  kill -KILL -- -"$pid" 2>/dev/null
  wait "$pid"
fi
rm -rf "$scratch"

elapsed=$(( $(date +%s) - start ))
echo "$elapsed" > "$out_dir.time"
cpu=$(awk 'NF == 2 { printf "%d", $1 + $2 }' "$out_dir.cpu" 2>/dev/null)

expected=$(awk '$1 == "expect" { print toupper($2) }' "$sby_file")
result=$(awk 'NR == 1 { print $1 }' "$out_dir/status" 2>/dev/null)
if [ "$stopped" = 1 ]; then
  echo "$(basename "$sby_file" .sby): stopped at the limit of $limit s"
  exit 1
fi
echo "$(basename "$sby_file" .sby): ${result:-no status} in $elapsed s, ${cpu:-?} s of processor time" \
  "(sby exit $code)"
[ -n "$result" ] && [ "$result" = "${expected:-PASS}" ]
