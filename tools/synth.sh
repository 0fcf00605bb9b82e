#!/usr/bin/env bash
# Full-size synthesis and timing of rdc_top at the slow corner
set -euo pipefail
cd "$(dirname "$0")/.."
out=build/synth/top
mkdir -p "$out"
: "${FLOW_HOME:?FLOW_HOME must point to the layout flow, which holds the ASAP7 libraries}"

echo "synth: gatesyn on rdc_top at 1739 ps, reports in $out"
status=0
TMPDIR=/tmp gatesyn tools/synth.tcl rdc_top "$out" all rtl/rdc_top.f >"$out/synth.log" 2>&1 || status=$?
grep -E '^(synth:|Warning:)|FLOW-04[0-6]' "$out/synth.log" || true

if [ -f "$out/units.txt" ]; then
  echo "synth: cells, registers, macros, area and worst slack before repair by unit"
  cat "$out/units.txt"
  echo "synth: macros in the netlist"
  cat "$out/macros.txt"
fi
if [ "$status" -ne 0 ]; then
  echo "synth: FAIL (exit $status, log $out/synth.log)"
  exit "$status"
fi
echo "synth: done"
