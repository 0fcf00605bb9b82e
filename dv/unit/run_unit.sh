#!/usr/bin/env bash
# Run the unit testbenches in the simulator and in Verilator
#
# Usage: dv/unit/run_unit.sh [all|sim|verilator] [testbench ...]
# Without testbench names every dv/unit/*_tb.f runs, and so does the reference
# model self-test in dv/tests. SIM_RUN names the simulator command (see
# tools/tools.mk). JOBS limits the runs at once and VERILATOR_JOBS the compile
# jobs of each Verilator build.
set -u
cd "$(dirname "$0")/../.."
mode=${1:-all}
shift || true
build=build/unit
mkdir -p "$build"
jobs=${JOBS:-$(nproc)}
vl_jobs=${VERILATOR_JOBS:-2}
seed=1

case "$mode" in
  all) kinds=(sim vl) ;;
  sim) kinds=(sim) ;;
  verilator) kinds=(vl) ;;
  *)
    echo "usage: $0 [all|sim|verilator] [testbench ...]"
    exit 2
    ;;
esac
if [[ " ${kinds[*]} " == *" sim "* ]]; then
  : "${SIM_RUN:?SIM_RUN must name the simulator command (see tools/tools.mk)}"
fi

tops=()
if [ $# -gt 0 ]; then
  tops=("$@")
else
  for flist in dv/unit/*_tb.f dv/tests/*.f; do
    tops+=("$(basename "$flist" .f)")
  done
fi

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
  $SIM_RUN -f rtl/rdc_macros_sim.f -f "$flist" --top "$top" --seed "$seed" >"$build/$top.sim.log" 2>&1
  judge $? "$build/$top.sim.log" >"$build/$top.sim.verdict"
}

# Build with unique X values and run from a random state drawn from the seed.
# The testbench tasks compile into one large function, so the build is
# unoptimised. Line, branch and cover property counts of the run go to its
# own coverage file, which make coverage reads.
run_verilator() {
  local top=$1 flist=$2
  local started
  started=$(date +%s)
  rm -f "$build/$top.coverage.dat"
  if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j "$vl_jobs" -CFLAGS -O0 \
      --x-initial unique --x-assign unique \
      --coverage-line --coverage-user --coverage-per-instance dv/coverage/coverage.vlt \
      --top-module "$top" -Mdir "$build/$top.vl" -f rtl/rdc_macros_sim.f -f "$flist" \
      >"$build/$top.vl.build.log" 2>&1; then
    echo "unit: $top Verilator build done after $(($(date +%s) - started)) s"
    "$build/$top.vl/V$top" +verilator+rand+reset+2 "+verilator+seed+$seed" \
      "+verilator+coverage+file+$build/$top.coverage.dat" >"$build/$top.vl.log" 2>&1
    judge $? "$build/$top.vl.log" >"$build/$top.vl.verdict"
  else
    echo "unit: $top Verilator build FAILED"
    echo FAIL >"$build/$top.vl.verdict"
    cp "$build/$top.vl.build.log" "$build/$top.vl.log"
  fi
}

for top in "${tops[@]}"; do
  flist=dv/unit/$top.f
  [ -f "$flist" ] || flist=dv/tests/$top.f
  for kind in "${kinds[@]}"; do
    rm -f "$build/$top.$kind.verdict"
    if [ ! -f "$flist" ]; then
      echo "unit: no testbench $flist"
      continue
    fi
    echo "unit: starting $top in $([ "$kind" = sim ] && echo the simulator || echo Verilator)"
    if [ "$kind" = sim ]; then
      run_sim "$top" "$flist" &
    else
      run_verilator "$top" "$flist" &
    fi
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do sleep 1; done
  done
done
wait

pass=0
fail=0
for top in "${tops[@]}"; do
  for kind in "${kinds[@]}"; do
    verdict=$(cat "$build/$top.$kind.verdict" 2>/dev/null || echo FAIL)
    name=$([ "$kind" = sim ] && echo simulator || echo Verilator)
    echo "unit: $top $name $verdict"
    if [ "$verdict" = PASS ]; then
      pass=$((pass + 1))
    else
      fail=$((fail + 1))
      tail -20 "$build/$top.$kind.log" 2>/dev/null
    fi
  done
done
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
