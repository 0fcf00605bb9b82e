#!/usr/bin/env bash
# Run every unit testbench in the simulator and in Verilator
set -u
cd "$(dirname "$0")/../.."
: "${SIM_RUN:?SIM_RUN must name the simulator command (see tools/tools.mk)}"
build=build/unit
mkdir -p "$build"
pass=0
fail=0
for flist in dv/unit/*_tb.f; do
  top=$(basename "$flist" .f)

  echo "unit: $top in the simulator"
  if $SIM_RUN -f rtl/rdc_macros_sim.f -f "$flist" --top "$top" --seed 1 \
      >"$build/$top.sim.log" 2>&1 && grep -q '^PASS' "$build/$top.sim.log" \
      && ! grep -q '^FAIL' "$build/$top.sim.log"; then
    pass=$((pass + 1))
    echo "unit: $top simulator PASS"
  else
    fail=$((fail + 1))
    echo "unit: $top simulator FAIL (log $build/$top.sim.log)"
    tail -20 "$build/$top.sim.log"
  fi

  echo "unit: $top in Verilator"
  if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 0 \
      --top-module "$top" -Mdir "$build/$top.vl" -f rtl/rdc_macros_sim.f -f "$flist" \
      >"$build/$top.vl.build.log" 2>&1 \
      && "$build/$top.vl/V$top" >"$build/$top.vl.log" 2>&1 && grep -q '^PASS' "$build/$top.vl.log" \
      && ! grep -q '^FAIL' "$build/$top.vl.log"; then
    pass=$((pass + 1))
    echo "unit: $top Verilator PASS"
  else
    fail=$((fail + 1))
    echo "unit: $top Verilator FAIL (logs $build/$top.vl*.log)"
    tail -20 "$build/$top.vl.build.log" "$build/$top.vl.log" 2>/dev/null
  fi
done
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
