#!/usr/bin/env bash
# Equivalence arguments of the waived mutant rows that eqy cannot split: prove.sh
set -u
cd "$(dirname "${BASH_SOURCE[0]}")/../../.."
out=build/mutants/proofs
rm -rf "$out"
mkdir -p "$out"
failed=0

if TMPDIR=/tmp sby -f --prefix "$out/ar_ready" dv/mutants/proofs/conv_init_ar_ready.sby >"$out/ar_ready.log" 2>&1 &&
  [ "$(grep -c 'DONE (PASS' "$out/ar_ready.log")" -eq 2 ]; then
  echo "PROVED m045 conv_init_ar_ready"
else
  echo "ERROR m045 conv_init_ar_ready ($out/ar_ready.log)"
  failed=1
fi

if TMPDIR=/tmp yosys -q -l "$out/ep_clk.log" dv/mutants/proofs/conv_init_ep_clk.ys >/dev/null 2>&1; then
  echo "PROVED m065 conv_init_ep_clk"
else
  echo "ERROR m065 conv_init_ep_clk ($out/ep_clk.log)"
  failed=1
fi
exit "$failed"
