#!/usr/bin/env bash
# Build and run one test under Verilator: verilate.sh NAME FILELIST TOP SEED [EXTRA...]
set -u

name=$1
filelist=$2
top=$3
seed=$4
shift 4

verilator=${GX_VERILATOR:-verilator}
# Verilator's own threads. The C++ compile takes its jobs from the job server
# of the calling make when there is one, so that make -jN bounds the whole
# run, and GX_VL_JOBS of them otherwise.
jobs=${GX_VL_JOBS:-2}
# C++ optimisation of the model and of Verilator's run-time library, below
# Verilator's -Os to shorten the compile of the top testbenches
optimize=${GX_VL_OPT:--O1}
optimize_library=${GX_VL_OPT_LIBRARY:--O1}
# Verilator joins its C++ files into as many compile units as it has jobs
# unless told otherwise, and with two it left the top testbench's 600 files in
# two units that compile one after the other. Sixteen give the job server work
# to spread over the machine.
groups=${GX_VL_GROUPS:-16}
# build, run or both
step=${GX_VL_STEP:-both}
limit=${GX_SIM_TIMEOUT:-900}
root=build/vl
log=$root/tests/$name.log
status=$root/tests/$name.status
coverage=$root/coverage/$name.dat
mkdir -p "$root/tests" "$root/coverage" "$root/times"
if [ "$step" != build ]; then
  rm -f "$status" "$coverage"
fi
TIMEFORMAT='%R %U %S'

# Defines and C sources are built in, plusargs are given at run time
compile=()
models=()
plusargs=()
key=$top
for arg in "$@"; do
  case "$arg" in
  +define+* | +incdir+*)
    compile+=("$arg")
    key+=_$(echo "${arg#+*+}" | tr -c 'A-Za-z0-9\n' '_')
    ;;
  *.c) models+=("$arg") ;;
  *.cc | *.cpp) compile+=("$arg") ;;
  *) plusargs+=("$arg") ;;
  esac
done
build=$root/build/$key

# Verilator runs the C compiler from the build folder and names the testbench's
# C models by their paths from the top of the tree, so that folder gets a link
# to dv/.
mkdir -p "$build"
ln -sfn "$PWD/dv" "$build/dv"

# One build per top and define set. Tests that share it wait on the lock,
# and Verilator skips the work when no source has changed. A run alone takes
# the build as it is, and fails when the last build did not finish.
if [ "$step" = run ]; then
  cp "$build/build.log" "$log" 2>/dev/null || : >"$log"
  [ -f "$build/built" ] && [ -x "$build/V$top" ]
else
  (
    flock 9
    rm -f "$build/built"

    # C models are compiled as C, since Verilator hands its sources to the C++
    # compiler. An object only changes when its source does, to keep the build.
    for model in "${models[@]}"; do
      object=$build/$(basename "$model" .c).o
      cc -O2 -I"$("$verilator" --getenv VERILATOR_ROOT)/include/vltstd" -c "$model" \
        -o "$object.new" >"$build/build.log" 2>&1 || { cp "$build/build.log" "$log"; exit 1; }
      if cmp -s "$object.new" "$object"; then
        rm "$object.new"
      else
        mv "$object.new" "$object"
      fi
      compile+=("$PWD/$object")
    done

    parallel=()
    case " ${MAKEFLAGS:-} " in
    *jobserver-auth*) ;;
    *) parallel=(-j "$jobs") ;;
    esac
    before=$(stat -c %Y "$build/V$top" 2>/dev/null)
    {
      time "$verilator" --main --exe -j "$jobs" --output-groups "$groups" -Mdir "$build" \
        -f dv/coverage/verilator.f -f "$filelist" "${compile[@]}" --top-module "$top" \
        >"$build/build.log" 2>&1
    } 2>"$build/time.verilate"
    result=$?
    if [ "$result" -eq 0 ]; then
      {
        time "${GX_VL_MAKE:-make}" "${parallel[@]}" -C "$build" -f "V$top.mk" \
          -f "$PWD/dv/coverage/testbench.mk" GX_VL_TB="$top" OPT_FAST="$optimize" \
          OPT_GLOBAL="$optimize_library" "V$top" >>"$build/build.log" 2>&1
      } 2>"$build/time.compile"
      result=$?
    fi
    cp "$build/build.log" "$log"
    [ "$result" -eq 0 ] && touch "$build/built"
    if [ "$result" -eq 0 ] && [ "$(stat -c %Y "$build/V$top" 2>/dev/null)" != "$before" ]; then
      awk -v name="$key" 'FNR == 1 { step[++count] = sprintf("%.0f s (cpu %.0f s)", $1, $2 + $3) }
        END { print name, "verilate", step[1], "compile", step[2] }' \
        "$build/time.verilate" "$build/time.compile" >"$build/time.built"
    fi
    exit "$result"
  ) 9>"$build/lock"
fi
result=$?
if [ "$result" -ne 0 ]; then
  echo build >"$status"
  echo "verilate: $name does not build ($log)" >&2
  exit 1
fi
if [ "$step" = build ]; then
  exit 0
fi

# Random initial state of every variable from the seed, as in the simulator
{
  time timeout --kill-after=10 "$limit" "$build/V$top" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 +verilator+coverage+file+"$coverage" "${plusargs[@]}" >>"$log" 2>&1
} 2>"$root/tests/$name.time"
result=$?
awk -v name="$name" -v key="$key" 'FNR == 1 {
  printf "%s run %.0f s (cpu %.0f s) in %s\n", name, $1, $2 + $3, key }' \
  "$root/tests/$name.time" >"$root/times/$name"

# Verilator closes the run with lines of its own, each starting with a dash
last=$(awk 'NF && !/^- / { line = $0 } END { sub(/[ \t\r]+$/, "", line); print line }' "$log")
if [ "$result" -eq 124 ] || [ "$result" -eq 137 ]; then
  echo timeout >"$status"
  echo "verilate: $name timed out after $limit s ($log)" >&2
  exit 1
fi
if [ "$result" -ne 0 ] || [ "$last" != "TEST PASSED" ]; then
  echo fail >"$status"
  echo "verilate: $name exit $result, last line '$last' ($log)" >&2
  exit 1
fi
if [ ! -s "$coverage" ]; then
  echo fail >"$status"
  echo "verilate: $name wrote no coverage data ($log)" >&2
  exit 1
fi
echo pass >"$status"
