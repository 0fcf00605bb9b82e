#!/usr/bin/env bash
# Run every formal proof and fail unless each one passes
#
# Usage: formal/run_formal.sh [proof ...], for example rdc_fifo or rdc_fifo:d3;
# with no argument every proof below is run, and then every harness in the
# simulator. A proof named without a task also runs its own harness in the
# simulator. A proof that fails, errors or runs past its time limit fails the
# script, and so does a harness that fails in the simulator. FORMAL_JOBS
# proofs (2 by default) run side by side.
set -u
cd "$(dirname "$0")/.."
build=build/formal
limit=${FORMAL_TIMEOUT:-2400}
mkdir -p "$build/src"

# Proofs as file:task, the longest first
proofs=(
  rdc_port:reads
  rdc_snoop:prove
  rdc_port:cover
  rdc_port:writes
  rdc_spec_port:prove
  rdc_wbb:prove
  rdc_own:prove
  rdc_snoop:progress
  rdc_spec_port:cover
  rdc_wbb:cover
  rdc_snoop:cover
  rdc_own:cover
  rdc_fifo:d4
  rdc_fifo:d3
  rdc_fifo:d1
  rdc_rr_arb:n4
  rdc_rr_arb:n3
  rdc_rr_arb:n5_grant
  rdc_mshr_slice:bmc
  rdc_mshr_slice:cover
)
flists=(formal/*_fv_tb.f)
if [ $# -gt 0 ]; then
  proofs=()
  flists=()
  for name in "$@"; do
    if [[ $name == *:* ]]; then
      proofs+=("$name")
    else
      [ -f "formal/${name}_fv_tb.f" ] && flists+=("formal/${name}_fv_tb.f")
      for task in $(sed -n '/^\[tasks\]/,/^\[/p' "formal/$name.sby" | grep -v '^\[' | grep -v '^$'); do
        proofs+=("$name:$task")
      done
    fi
  done
fi

# Copy the FIFO without its two concurrent assertions, which the formal
# reader cannot take because they are not kept out of synthesis; the logic
# is left as it is
grep -v 'assert property' rtl/rdc_fifo.sv >"$build/src/rdc_fifo.sv"
removed=$(($(wc -l <rtl/rdc_fifo.sv) - $(wc -l <"$build/src/rdc_fifo.sv")))
if [ "$removed" -ne 2 ]; then
  echo "formal: expected to leave out 2 assertion lines of rtl/rdc_fifo.sv, found $removed"
  exit 1
fi

# Run one proof and leave its verdict line in the build folder
run_proof() {
  local proof=$1 file=${1%%:*} task=${1#*:}
  local dir=$build/$file start status took verdict
  start=$(date +%s)
  (cd formal && timeout "$limit" sby -f -d "../${dir}_$task" "$file.sby" "$task") >"$build/$file.$task.log" 2>&1
  status=$?
  took=$(($(date +%s) - start))
  verdict=$(head -1 "${dir}_$task/status" 2>/dev/null | awk '{print $1}')
  if [ "$status" -eq 0 ] && [ "$verdict" = PASS ]; then
    echo "formal: $file $task PASS in ${took}s" >"$build/$file.$task.verdict"
  else
    [ "$status" -eq 124 ] && verdict="TIMEOUT after ${limit}s"
    {
      echo "formal: $file $task FAIL (${verdict:-no status}, exit $status) in ${took}s, see $build/$file.$task.log"
      grep -E 'Assert failed|failed assertion|ERROR' "$build/$file.$task.log" | head -5
    } >"$build/$file.$task.verdict"
  fi
  cat "$build/$file.$task.verdict"
}

# Run the proofs, FORMAL_JOBS at a time
jobs_max=${FORMAL_JOBS:-2}
for proof in "${proofs[@]}"; do
  rm -f "$build/${proof%%:*}.${proof#*:}.verdict"
done
for proof in "${proofs[@]}"; do
  while [ "$(jobs -pr | wc -l)" -ge "$jobs_max" ]; do
    wait -n
  done
  echo "formal: ${proof%%:*} ${proof#*:} started"
  run_proof "$proof" &
done
wait

# Collect the verdicts; a proof without one failed
failed=()
for proof in "${proofs[@]}"; do
  if ! grep -q ' PASS in ' "$build/${proof%%:*}.${proof#*:}.verdict" 2>/dev/null; then
    failed+=("$proof")
  fi
done

# Run each harness under its random testbench in the simulator, where the
# concurrent forms of the properties are checked
benches=()
if [ ${#flists[@]} -gt 0 ]; then
  : "${SIM_RUN:?SIM_RUN must name the simulator command (see tools/tools.mk)}"
  for flist in "${flists[@]}"; do
    top=$(basename "$flist" .f)
    benches+=("$top")
    echo "formal: $top started in the simulator"
    $SIM_RUN -f "$flist" --top "$top" --seed 1 >"$build/$top.sim.log" 2>&1
    status=$?
    if [ "$status" -eq 0 ] && grep -q '^PASS' "$build/$top.sim.log" \
        && ! grep -q '^FAIL' "$build/$top.sim.log"; then
      echo "formal: $top PASS in the simulator"
    else
      echo "formal: $top FAIL in the simulator (exit $status), see $build/$top.sim.log"
      failed+=("$top")
    fi
  done
fi

total=$((${#proofs[@]} + ${#benches[@]}))
if [ ${#failed[@]} -eq 0 ]; then
  echo "formal: PASS, ${#proofs[@]} proofs and ${#benches[@]} simulations"
  exit 0
fi
echo "formal: FAIL, ${#failed[@]} of $total: ${failed[*]}"
exit 1
