#!/usr/bin/env bash
# Fail unless every tool of the flow is on PATH
missing=()
for tool in poppy gatesyn laypnr eqcheck verilator slang yosys sby; do
  command -v "$tool" >/dev/null || missing+=("$tool")
done
if [ "${#missing[@]}" -gt 0 ]; then
  echo "not on PATH: ${missing[*]}"
  exit 1
fi
