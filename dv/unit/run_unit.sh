#!/usr/bin/env bash
# Run the unit testbenches in the simulator and in Verilator
#
# Usage: dv/unit/run_unit.sh [testbench ...], for example rdc_own_tb; with no
# argument every dv/unit/*_tb.f is run.
set -u
cd "$(dirname "$0")/../.."
: "${SIM_RUN:?SIM_RUN must name the simulator command (see tools/tools.mk)}"
build=build/unit
mkdir -p "$build"
jobs=${JOBS:-$(nproc)}

# Judge one run by its exit code and its verdict lines
judge() {
  local status=$1 log=$2
  if [ "$status" -eq 0 ] && grep -q '^PASS' "$log" && ! grep -q '^FAIL' "$log"; then
    echo PASS
  else
    echo FAIL
  fi
}

run_sim() {
  local top=$1 flist=$2
  $SIM_RUN -f rtl/rdc_macros_sim.f -f "$flist" --top "$top" --seed 1 >"$build/$top.sim.log" 2>&1
  judge $? "$build/$top.sim.log" >"$build/$top.sim.verdict"
}

# Optimisation is off because the testbench tasks compile into one large function
run_verilator() {
  local top=$1 flist=$2
  if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 -CFLAGS -O0 \
      --top-module "$top" -Mdir "$build/$top.vl" -f rtl/rdc_macros_sim.f -f "$flist" \
      >"$build/$top.vl.build.log" 2>&1; then
    "$build/$top.vl/V$top" >"$build/$top.vl.log" 2>&1
    judge $? "$build/$top.vl.log" >"$build/$top.vl.verdict"
  else
    echo FAIL >"$build/$top.vl.verdict"
    cp "$build/$top.vl.build.log" "$build/$top.vl.log"
  fi
}

flists=(dv/unit/*_tb.f)
if [ $# -gt 0 ]; then
  flists=()
  for name in "$@"; do
    flists+=("dv/unit/${name%.f}.f")
  done
fi

tops=()
for flist in "${flists[@]}"; do
  top=$(basename "$flist" .f)
  tops+=("$top")
  echo "unit: starting $top in the simulator and in Verilator"
  rm -f "$build/$top.sim.verdict" "$build/$top.vl.verdict"
  run_sim "$top" "$flist" &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do sleep 1; done
  run_verilator "$top" "$flist" &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do sleep 1; done
done
wait

pass=0
fail=0
for top in "${tops[@]}"; do
  for kind in sim vl; do
    verdict=$(cat "$build/$top.$kind.verdict" 2>/dev/null || echo FAIL)
    name=$([ "$kind" = sim ] && echo simulator || echo Verilator)
    echo "unit: $top $name $verdict"
    if [ "$verdict" = PASS ]; then
      pass=$((pass + 1))
    else
      fail=$((fail + 1))
      tail -20 "$build/$top.$kind.log"
    fi
  done
done
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
