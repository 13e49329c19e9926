#!/usr/bin/env bash
# Run the equivalence proof of one mutant row: prove.sh ID eqy|FILE.sby|FILE.ys [ARGUMENT...]
set -u

id=${1:?usage: prove.sh ID PROOF [ARGUMENT...]}
proof=${2:?usage: prove.sh ID PROOF [ARGUMENT...]}
shift 2
limit=${GX_MUTANT_TIMEOUT:-1200}
here=dv/mutants
out=build/mutants/proofs/$id
log=$out/proof.log
rm -rf "$out"
mkdir -p "$out"

case $proof in
eqy)
  timeout --kill-after=10 "$limit" "$here/equiv.sh" "$id" "$@" >"$log" 2>&1
  result=$?
  ;;
*.sby)
  # Every task of the file must end in a pass
  tasks=$(awk '/^\[/ { inside = ($0 == "[tasks]") ; next } inside && NF { count++ } END { print count + 0 }' \
    "$here/proofs/$proof")
  [ "$tasks" -gt 0 ] || tasks=1
  TMPDIR=/tmp timeout --kill-after=10 "$limit" sby -f --prefix "$out/${proof%.sby}" \
    "$here/proofs/$proof" >"$log" 2>&1
  result=$?
  if [ "$result" -eq 0 ] && [ "$(grep -c 'DONE (PASS' "$log")" -ne "$tasks" ]; then
    result=1
  fi
  ;;
*.ys)
  TMPDIR=/tmp timeout --kill-after=10 "$limit" yosys -q -l "$log" "$here/proofs/$proof" >/dev/null 2>&1
  result=$?
  ;;
*)
  echo "prove: unknown proof '$proof' for $id" >"$log"
  result=1
  ;;
esac

if [ "$result" -eq 124 ] || [ "$result" -eq 137 ]; then
  echo "timeout"
elif [ "$result" -eq 0 ]; then
  echo "proved"
else
  echo "failed"
fi
[ "$result" -eq 0 ]
