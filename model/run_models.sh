#!/bin/bash
# Protocol model checks
#
# Usage: model/run_models.sh [--long]
# Checks both models as specified, with the bias-flip and upgrade
# configurations, then each weakened rule, which must fail.
# --long adds the pipeline model with two snoops in flight.

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build="$root/build/model"
mkdir -p "$build"

long=0
if [ "${1:-}" = "--long" ]; then
  long=1
fi

for tool in rumur cc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "run_models: $tool not found (apt-get install -y rumur)" >&2
    exit 2
  fi
done

# Cores to use: verifiers compiled at a time, and threads of each check
jobs_max=${MODEL_JOBS:-2}
threads_max=${MODEL_THREADS:-2}

# Bias flips: one flip and one write per run, three requests in the
# device-to-host run and one port and two requests in the host-to-device run,
# see protocol_model.rst
to_host=(
  's/^  WRITE_LIMIT: 2;/  WRITE_LIMIT: 1;/'
  's/^  REQUEST_LIMIT: 0;/  REQUEST_LIMIT: 3;/'
  's/^  FLIP_LIMIT: 0;/  FLIP_LIMIT: 1;/'
  's/^  DEVICE_START: false;/  DEVICE_START: true;/'
)
to_device=(
  's/^  PORT_COUNT: 2;/  PORT_COUNT: 1;/'
  's/^  WRITE_LIMIT: 2;/  WRITE_LIMIT: 1;/'
  's/^  REQUEST_LIMIT: 0;/  REQUEST_LIMIT: 2;/'
  's/^  FLIP_LIMIT: 0;/  FLIP_LIMIT: 1;/'
)

# Partial writes and host write-backs: two lines of the set
upgrade=(
  's/^  LINE_COUNT: 3;/  LINE_COUNT: 2;/'
  's/^  PARTIAL_WRITES: false;/  PARTIAL_WRITES: true;/'
  's/^  HOST_WRITEBACKS: false;/  HOST_WRITEBACKS: true;/'
)
failures=0
passed=0

# Call ACTION NAME MODEL EXPECT LIMIT [SED...] for every check.
# EXPECT is "clean" (no error) or "error" (a counterexample).
each_check() {
  local action=$1 f

  # Rules as specified
  $action rdc_msg rdc_msg clean 1200
  $action rdc_msg_to_device rdc_msg clean 1200 "${to_device[@]}"
  $action rdc_msg_to_host rdc_msg clean 1200 "${to_host[@]}"
  $action rdc_pipe rdc_pipe clean 1200
  $action rdc_pipe_upgrade rdc_pipe clean 1200 "${upgrade[@]}"
  if [ "$long" -eq 1 ]; then
    $action rdc_pipe_two_snoops rdc_pipe clean 1200 's/^  SNOOP_SLOTS: 1;/  SNOOP_SLOTS: 2;/'
  fi

  # Weakened rules
  for f in 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15; do
    $action "rdc_msg_fault$f" rdc_msg error 600 "s/^  FAULT: 0;/  FAULT: $f;/"
  done
  $action rdc_msg_fault16 rdc_msg error 600 "${to_device[@]}" 's/^  FAULT: 0;/  FAULT: 16;/'
  for f in 17 18 19 20; do
    $action "rdc_msg_fault$f" rdc_msg error 600 "${to_host[@]}" "s/^  FAULT: 0;/  FAULT: $f;/"
  done
  for f in 1 2 3 4 5 6 7 8; do
    $action "rdc_pipe_fault$f" rdc_pipe error 600 "s/^  FAULT: 0;/  FAULT: $f;/"
  done
}

# Generate and compile one verifier in the background
build() {
  local name=$1 model=$2 expect=$3
  shift 4
  local src="$build/$name.m" threads=$threads_max expr
  # Weakened variants run on one thread, so their counterexample is repeatable
  if [ "$expect" = error ]; then
    threads=1
  fi
  cp "$root/model/$model.m" "$src"
  rm -f "$build/$name"

  # Apply the configuration, and refuse one whose constant was not found
  for expr in "$@"; do
    cp "$src" "$src.before"
    sed -i "$expr" "$src"
    if cmp -s "$src" "$src.before"; then
      echo "run_models: $name: '$expr' matches nothing" > "$build/$name.build.log"
      return
    fi
  done
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do
    wait -n
  done
  (
    rm -f "$build/$name"
    rumur --quiet --pack-state off --threads "$threads" --output "$build/$name.c" "$src" \
      && cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread
  ) > "$build/$name.build.log" 2>&1 &
}

# Run one verifier and judge its result
check() {
  local name=$1 expect=$3 limit=$4
  local log="$build/$name.log" result states status start elapsed

  if [ ! -x "$build/$name" ]; then
    echo "run_models: $name: FAIL, build error (see $build/$name.build.log)"
    failures=$((failures + 1))
    return
  fi

  echo "run_models: $name: checking (limit ${limit}s)"
  start=$SECONDS
  timeout "$limit" "$build/$name" > "$log" 2>&1
  status=$?
  elapsed=$((SECONDS - start))
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$log" | tail -1)

  if ! grep -q 'State Space Explored' "$log"; then
    result="did not finish (status $status)"
  elif [ "$status" -eq 0 ] && grep -q 'No error found' "$log"; then
    result="clean"
  elif grep -q 'error(s) found' "$log"; then
    result="error: $(grep -A3 'error trace for the error' "$log" | sed -n '2,4p' \
      | grep -v '^[[:space:]]*$' | head -1 \
      | sed 's/^[[:space:]]*//; s/^Assertion failed: [^ ]*: /assertion: /')"
  else
    result="unexpected checker output (status $status)"
  fi

  if { [ "$expect" = clean ] && [ "$result" = clean ]; } \
     || { [ "$expect" = error ] && [ "${result#error: }" != "$result" ]; }; then
    echo "run_models: $name: ok, $result, $states, ${elapsed}s"
    passed=$((passed + 1))
  else
    echo "run_models: $name: FAIL, expected $expect, got $result, $states, ${elapsed}s (see $log)"
    failures=$((failures + 1))
  fi
}

echo "run_models: generating and compiling the verifiers ($jobs_max at a time)"
each_check build
wait

each_check check

echo "$passed passed, $failures failed"
[ "$failures" -eq 0 ]
