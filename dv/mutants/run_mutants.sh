#!/usr/bin/env bash
# Apply each planted fault of the units in CI to a copy and run its test
# A mutant is killed when its test fails, including by the cycle watchdog.
set -u
cd "$(dirname "$0")/../.."
: "${SIM_RUN:?SIM_RUN must name the simulator command (see tools/tools.mk)}"
table=dv/mutants/mutants.tsv
units=dv/mutants/ci_units.txt
root=build/mutants
mkdir -p "$root"
killed=0
survived=0
broken=0

while IFS=$'\t' read -r id unit class file line old new test; do
  [ "$id" = "id" ] && continue
  grep -qx "$unit" "$units" || continue
  work="$root/$id"
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl dv "$work/"

  # The drawn line must still hold its old text
  current=$(sed -n "${line}p" "$work/$file")
  if [ "$current" != "$old" ]; then
    echo "mutants: $id $file:$line no longer holds its drawn text"
    broken=$((broken + 1))
    continue
  fi
  NEW_TEXT="$new" awk -v n="$line" 'NR == n { print ENVIRON["NEW_TEXT"]; next } { print }' \
    "$work/$file" >"$work/$file.mut" && mv "$work/$file.mut" "$work/$file"

  kind=${test%%:*}
  name=${test#*:}
  echo "mutants: $id ($unit, $class) against $test"
  if [ "$kind" = "unit" ]; then
    (cd "$work" && $SIM_RUN -f rtl/rdc_macros_sim.f -f "dv/unit/$name.f" --top "$name" --seed 1) \
      >"$work/run.log" 2>&1
  else
    (cd "$work" && dv/run_tests.sh sim "$name") >"$work/run.log" 2>&1
  fi
  status=$?
  if grep -qE "compile error|syntax error|Error-\[|elaboration failed" "$work/run.log"; then
    echo "mutants: $id does not build"
    broken=$((broken + 1))
  elif [ $status -ne 0 ] || grep -q '^FAIL' "$work/run.log" || ! grep -q '^PASS' "$work/run.log"; then
    echo "mutants: $id killed"
    killed=$((killed + 1))
  else
    echo "mutants: $id SURVIVED"
    survived=$((survived + 1))
  fi
done <"$table"

echo "mutants: $killed killed, $survived survived, $broken not run"
echo "$killed passed, $((survived + broken)) failed"
[ $survived -eq 0 ] && [ $broken -eq 0 ]
