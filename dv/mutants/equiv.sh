#!/usr/bin/env bash
# Prove a mutant row of a leaf module equal to the original with eqy: equiv.sh ID
set -euo pipefail

id=${1:?usage: equiv.sh ID}
root=$(pwd)
table=${GX_MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
if [ -z "$row" ]; then
  echo "equiv: no row $id in $table" >&2
  exit 1
fi
IFS=$'\x1f' read -r _ file line old new _ <<<"${row//$'\t'/$'\x1f'}"
top=$(basename "$file" .sv)

# Gold and gate copies of the one file, the gate with the row applied
work=$root/build/mutants/equiv/$id
rm -rf "$work"
mkdir -p "$work"
cp "$file" "$work/gold.sv"
OLD=$old NEW=$new LINE=$line perl -ne '
  if ($. == $ENV{LINE}) {
    my ($indent, $text) = /^(\s*)(.*?)\s*$/;
    die "equiv: line $ENV{LINE} no longer reads the old text\n" if $text ne $ENV{OLD};
    $_ = "$indent$ENV{NEW}\n";
  }
  print;' "$file" >"$work/gate.sv"

packages="$root/rtl/pkg/gx_pkg.sv $root/rtl/pkg/gx_axi_pkg.sv"
cat >"$work/$id.eqy" <<EOF
[gold]
read_slang $packages gold.sv --top $top
prep -top $top

[gate]
read_slang $packages gate.sv --top $top
prep -top $top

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
tail -n 3 "$id.log"
grep -q 'Successfully proved designs equivalent' "$id.log"
