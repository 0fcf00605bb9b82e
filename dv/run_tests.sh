#!/usr/bin/env bash
# Run the top-level tests in the simulator and in Verilator
#
# Usage: dv/run_tests.sh [all|sim|verilator] [test ...]
# SIM_RUN names the simulator command (see tools/tools.mk). JOBS limits the
# tests run at once and the compile jobs of the Verilator build, and TB_F
# replaces the testbench file list.
set -u
cd "$(dirname "$0")/.."
mode=${1:-all}
shift || true
build=build/tb
mkdir -p "$build"
jobs=${JOBS:-$(nproc)}
flist=${TB_F:-dv/tb.f}
started=$(date +%s)

# Tests and their fixed seeds, longest first by four-state simulator run time
tests=(
  flip_region_traffic_dirty:1
  reconfig_random:2 reconfig_random:1 reconf_random:3 reconf_random:4 flip_to_device:1
  reconf_random:5 reconf_random:1 reconf_random:6 reconf_random:2 flip_region_traffic:1
  measure_flip_impact_to_device:1 measure_miss_bw_clean:1 measure_flip_impact_to_host:1
  reconf_case_1:1 measure_miss_bw_dirty:1 flip_snoop_held:1 flip_to_host:1
  range_flush_traffic:1 range_invalidate_traffic:1 range_flush_write_traffic:1
  random:1 random:2 measure_hit_throughput:1
  flip_commit_after_traffic:1 flip_hostbias_walked:1 flip_req_phases:1 flip_req_dm_fill:1
  flip_req_dirty:1 flip_req_victim:1 flip_req_clean:1 flip_req_absent:1 flip_req_wbb:1
  reset_mid_traffic:1 reset_mid_traffic:2 race_random_long:1 random:4 snpinv_same_cycle_data:1
  bank_slot_race:1 rsv_dirty_wait:1 rsv_reuse_set:1
  range_invalidate:1 random:3 way_mask_change:1 race_random_long:2 range_flush:1 reset_operation:1
  race_random:8 race_random:4 park_under_traffic:1 evictions:1 race_random:6 reset_during_walk:1
  race_random:1 race_random:7 range_nothing:1 snoop_table:1 park_oldest_first:1 race_random:3
  race_random:5 spec_event_order:1
  device_bias:1 snoop_presented_request:1 regs_all:1 snpinv_victim_handoff:1 model_c5:1
  snpinv_before_go:1 race_random:2 snpinv_same_cycle_go:1 snoop_at_go:1 spec_hit_poisoned:1
  read_hit_miss:1 model_c6:1 write_miss_poison:1 snoop_around_go_data:1 merged_first_committed:1
  snpinv_fill_upgrade:1 model_c3:1 flip_dm_write_error:1 dmem_errors:1 retry_after_spec:1
  merge_offsets:1 snoop_evict_race:1 hit_pending_go:1 model_c4:1 writes:1 mshr_full_same_line:1
  snoop_interlock:1 measure_hit_latency:1 spec_ids_exhausted:1 measure_merged_first_beat:1
  merge_ports:1 unsupported_bursts:1 snoop_wbb_stalled:1 model_c7:1 host_data_burst:1
  measure_squash_replay_hot:1 retry_repeat:1 protocol_errors:1 model_c2:1 measure_miss_first_beat:1
  flip_walk_upgrade_go_m:1 dm_r_stalled:1
)

# Failing tests listed as known issues in the README: they run, and their
# failure is reported without failing the run
known=(
)

if [ $# -gt 0 ]; then
  tests=()
  for name in "$@"; do
    case "$name" in *:*) tests+=("$name") ;; *) tests+=("$name:1") ;; esac
  done
fi

case "$mode" in
  all) sims=(sim verilator) ;;
  sim | verilator) sims=("$mode") ;;
  *)
    echo "usage: $0 [all|sim|verilator] [test[:seed] ...]"
    exit 2
    ;;
esac

pass=0
fail=0
known_fail=0
failed=()
logs=()

# Build the Verilator model once for every seed, with unique X values and
# line, branch and cover property coverage, each run writing its own file.
# Verilator's own optimisations are off (-O0): on this design its dataflow and
# gate passes ran for tens of CPU minutes, against about one minute for the
# whole front end without them, and the tests run fast enough unoptimised. The
# test sequences are compiled unoptimised too, because the C++ compiler takes
# far too long on their large functions, and the rest of the model optimised.
# Their files include the plain header instead of the precompiled one, which
# only serves the optimised flags.
build_verilator() {
  local dir=$build/vl
  verilator --cc --exe --main --timing --assert -Wno-fatal -O0 --x-initial unique --x-assign unique \
    --coverage-line --coverage-user --coverage-per-instance dv/coverage/coverage.vlt \
    --output-groups 0 --top-module rdc_tb -Mdir "$dir" -o rdc_tb -f "$flist" || return 1
  {
    echo "include Vrdc_tb.mk"
    grep -l -e '__Vfork_' -e 'eval_initial__TOP__Vtiming' "$dir"/*.cpp | grep -v '__Slow' \
      | sed -e 's|.*/||' -e 's|\.cpp$|.o: VK_PCH_I_FAST = -O0 -include Vrdc_tb__pch.h|'
  } >"$dir/split_opt.mk"
  make -C "$dir" -f split_opt.mk -j "$jobs" rdc_tb
}

if [[ " ${sims[*]} " == *" verilator "* ]]; then
  echo "tests: building the Verilator model"
  build_verilator >"$build/vl.build.log" 2>&1 &
  vl_build_pid=$!
fi
if [[ " ${sims[*]} " == *" sim "* ]]; then
  : "${SIM_RUN:?SIM_RUN must name the simulator command (see tools/tools.mk)}"
fi

# Wait for the Verilator build; a failed build fails every Verilator test
wait_verilator_build() {
  local build_started=$1
  if wait "$vl_build_pid"; then
    echo "tests: Verilator build done after $(($(date +%s) - build_started)) s"
    return 0
  fi
  echo "tests: Verilator build FAILED (log $build/vl.build.log)"
  tail -20 "$build/vl.build.log"
  fail=$((fail + ${#tests[@]}))
  failed+=("verilator build")
  return 1
}

# Run one test and judge it by its exit code and its last verdict line
run_one() {
  local sim=$1 name=$2 seed=$3
  local log="$build/$name.$seed.$sim.log"
  local run_started=$SECONDS
  if [ "$sim" = sim ]; then
    $SIM_RUN -f "$flist" --top rdc_tb --seed "$seed" "+TEST=$name" "+SEED=$seed" >"$log" 2>&1
  else
    rm -f "$build/$name.$seed.coverage.dat"
    "$build/vl/rdc_tb" "+TEST=$name" "+SEED=$seed" +verilator+rand+reset+2 "+verilator+seed+$seed" \
      "+verilator+coverage+file+$build/$name.$seed.coverage.dat" >"$log" 2>&1
  fi
  local status=$?
  echo $((SECONDS - run_started)) >"$build/$name.$seed.$sim.seconds"
  if [ $status -eq 0 ] && [ "$(grep -E '^(PASS|FAIL) ' "$log" | tail -1)" = "PASS $name" ]; then
    echo "PASS"
  else
    echo "FAIL"
  fi
}

# The simulator's tests run while the Verilator model builds
for sim in "${sims[@]}"; do
  if [ "$sim" = verilator ] && ! wait_verilator_build "$started"; then
    continue
  fi
  step_started=$(date +%s)
  echo "tests: running ${#tests[@]} tests in $sim, $jobs at a time"
  pids=()
  names=()
  for entry in "${tests[@]}"; do
    name=${entry%%:*}
    seed=${entry##*:}
    run_one "$sim" "$name" "$seed" >"$build/$name.$seed.$sim.verdict" &
    pids+=($!)
    names+=("$name:$seed")
    logs+=("$build/$name.$seed.$sim.log")
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do sleep 1; done
  done
  for index in "${!pids[@]}"; do
    wait "${pids[$index]}"
    entry=${names[$index]}
    verdict=$(cat "$build/${entry%%:*}.${entry##*:}.$sim.verdict")
    seconds=$(cat "$build/${entry%%:*}.${entry##*:}.$sim.seconds")
    echo "tests: $sim ${entry%%:*} seed ${entry##*:} $verdict after $seconds s"
    if [ "$verdict" = PASS ]; then
      pass=$((pass + 1))
    elif [[ " ${known[*]} " == *" $entry "* ]]; then
      known_fail=$((known_fail + 1))
      echo "tests: $sim ${entry%%:*} seed ${entry##*:} is a known issue"
    else
      fail=$((fail + 1))
      failed+=("$sim ${entry%%:*} seed ${entry##*:} (log $build/${entry%%:*}.${entry##*:}.$sim.log)")
    fi
  done
  echo "tests: $sim tests done after $(($(date +%s) - step_started)) s"
done

# Show the measurements and the failures
[ ${#logs[@]} -gt 0 ] && grep -h '^MEASURE' "${logs[@]}" 2>/dev/null | sort -u

# List every missed target, required or not
[ ${#logs[@]} -gt 0 ] && grep -h '^TARGET .*MISSED' "${logs[@]}" 2>/dev/null | sort -u
for item in "${failed[@]}"; do echo "tests: FAILED $item"; done
echo "$pass passed, $fail failed, $known_fail known issues failed"
[ "$fail" -eq 0 ]
