#!/usr/bin/env bash
# Prove a mutant row's module equal to the original with eqy: equiv.sh ID [READ_SLANG_OPTION...]
set -euo pipefail

id=${1:?usage: equiv.sh ID [READ_SLANG_OPTION...]}
shift
root=$(pwd)
table=${GX_MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
if [ -z "$row" ]; then
  echo "equiv: no row $id in $table" >&2
  exit 1
fi
IFS=$'\x1f' read -r _ file line old new _ <<<"${row//$'\t'/$'\x1f'}"
top=$(basename "$file" .sv)
name=$(basename "$file")

# Gold and gate copies of the one file under its own name, the gate with the row applied
work=$root/build/mutants/proofs/$id
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
cp "$file" "$work/gold/$name"
OLD=$old NEW=$new LINE=$line perl -ne '
  if ($. == $ENV{LINE}) {
    my ($indent, $text) = /^(\s*)(.*?)\s*$/;
    die "equiv: line $ENV{LINE} no longer reads the old text\n" if $text ne $ENV{OLD};
    $_ = "$indent$ENV{NEW}\n";
  }
  print;' "$file" >"$work/gate/$name"

# Every other module of the design is a black box, so only the row's own
# module is compared and its instances must see the same inputs in both. The
# frontend cannot box a module with a type parameter, so those are elaborated
# with the hierarchy kept and boxed after.
sources=()
blackboxes=()
while read -r source; do
  [ -n "$source" ] || continue
  if [ "$source" = "$file" ]; then
    sources+=("SIDE/$name")
    continue
  fi
  sources+=("$root/$source")
  grep -q 'parameter type' "$source" && continue
  while read -r module; do
    [ "$module" = "$top" ] || blackboxes+=(--blackboxed-module "$module")
  done < <(sed -nE 's/^\s*module\s+(\w+).*/\1/p' "$source")
done < <(cat rtl/gx_noc.f dv/models/models.f)
read_line="read_slang ${sources[*]} --top $top --keep-hierarchy ${blackboxes[*]} $*"
cut_line="blackbox =* =$top/* %d"
gold_read=${read_line//SIDE/$work/gold}
gate_read=${read_line//SIDE/$work/gate}

# The row's line must be elaborated on one side at least, or the proof says nothing
for side in gold gate; do
  yosys -q -p "${read_line//SIDE/$work/$side}" -p "hierarchy -top $top" \
    -p "tee -q -o $work/$side.count select -count a:src=*/$name:$line.*" >"$work/$side.elab.log" 2>&1 || true
done
cells=$(cat "$work/gold.count" "$work/gate.count" 2>/dev/null | awk '{ sum += $1 } END { print sum + 0 }' || true)
if [ "$cells" -eq 0 ]; then
  echo "equiv: $file:$line is not elaborated under these settings ($work)"
  exit 1
fi

cat >"$work/$id.eqy" <<EOF
[gold]
$gold_read
hierarchy -top $top
$cut_line
prep -top $top
async2sync

[gate]
$gate_read
hierarchy -top $top
$cut_line
prep -top $top
async2sync

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
EOF

# Only a proof passes. An undecided partition is a failure.
cd "$work"
TMPDIR=/tmp eqy -f "$id.eqy" >"$id.log" 2>&1 || true
tail -n 1 "$id.log"
grep -q 'Successfully proved designs equivalent' "$id.log"
