#!/usr/bin/env bash
# Apply each planted fault of the units in CI to a copy and run its test
# A mutant is killed when its test fails in the simulator or in Verilator,
# including by the cycle watchdog. The Verilator run is skipped when the
# simulator has killed it already.
set -u
cd "$(dirname "$0")/../.."
: "${SIM_RUN:?SIM_RUN must name the simulator command (see tools/tools.mk)}"
table=dv/mutants/mutants.tsv
units=${MUTANT_UNITS:-dv/mutants/ci_units.txt}
waivers=dv/mutants/waivers.tsv
root=build/mutants
jobs=${JOBS:-$(nproc)}
# Wall-clock limit of one run. Under the other checks of make ci a Verilator
# unit build alone took over 900 s on a loaded machine.
limit=${MUTANT_TIMEOUT:-1800}
mkdir -p "$root"

# Line of the occurrence of a text nearest a given line, empty if none
nearest_line() {
  OLD_TEXT="$3" awk -v want="$2" '
    $0 == ENVIRON["OLD_TEXT"] { d = NR - want; if (d < 0) d = -d; if (best == "" || d < bestd) { best = NR; bestd = d } }
    END { print best }' "$1"
}

# Run one mutant and leave its verdict in its folder
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local work="$root/$id"
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl dv "$work/"

  # The drawn text must still be there; when edits above it moved it, it is
  # followed to the occurrence nearest its drawn line
  if [ "$(sed -n "${line}p" "$work/$file")" != "$old" ]; then
    line=$(nearest_line "$work/$file" "$line" "$old")
    if [ -z "$line" ]; then
      echo GONE >"$work/verdict"
      return
    fi
  fi
  NEW_TEXT="$new" awk -v n="$line" 'NR == n { print ENVIRON["NEW_TEXT"]; next } { print }' \
    "$work/$file" >"$work/$file.mut" && mv "$work/$file.mut" "$work/$file"

  local kind=${test%%:*}
  local name=${test#*:}
  local sim status
  for sim in sim verilator; do
    if [ "$kind" = "unit" ]; then
      (cd "$work" && JOBS=1 VERILATOR_JOBS=1 timeout "$limit" dv/unit/run_unit.sh "$sim" "$name") \
        >"$work/run.$sim.log" 2>&1
    else
      (cd "$work" && JOBS=1 timeout "$limit" dv/run_tests.sh "$sim" "$name") >"$work/run.$sim.log" 2>&1
    fi
    status=$?
    if [ $status -eq 124 ]; then
      echo "TIMEOUT in $sim" >"$work/verdict"
      return
    elif grep -qE "^[^ ]*: error:|syntax error|Verilator build FAILED" "$work/run.$sim.log"; then
      echo "NOBUILD in $sim" >"$work/verdict"
      return
    elif grep -qE '^0 passed, 0 failed' "$work/run.$sim.log"; then
      echo "NORUN in $sim" >"$work/verdict"
      return
    elif [ $status -ne 0 ] || ! grep -qE '^[0-9]+ passed, 0 failed' "$work/run.$sim.log"; then
      echo "KILLED in $sim" >"$work/verdict"
      return
    fi
  done
  echo SURVIVED >"$work/verdict"
}

ids=()
while IFS=$'\t' read -r id unit class file line old new test; do
  [ "$id" = "id" ] && continue
  grep -qx "$unit" "$units" || continue
  ids+=("$id")
  echo "mutants: $id ($unit, $class) $file:$line against $test"
  run_one "$id" "$file" "$line" "$old" "$new" "$test" &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do sleep 1; done
done <"$table"
wait

# A survivor passes only with a passing equivalence proof or a waiver with its reason
killed=0
equivalent=0
waived=0
failed=0
for id in "${ids[@]}"; do
  verdict=$(cat "$root/$id/verdict" 2>/dev/null || echo NORESULT)
  reason=""
  if [ "$verdict" = SURVIVED ] && [ -f "$waivers" ]; then
    reason=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$waivers")
  fi
  if [[ "$verdict" == KILLED* ]]; then
    killed=$((killed + 1))
  elif [ "$verdict" = SURVIVED ] && [ -f "dv/mutants/equiv/$id.eqy" ] \
    && JOBS=$jobs dv/mutants/prove_equiv.sh "$id"; then
    verdict="SURVIVED, equivalent: proved by dv/mutants/equiv/$id.eqy"
    equivalent=$((equivalent + 1))
  elif [ -n "$reason" ]; then
    verdict="SURVIVED, waived: $reason"
    waived=$((waived + 1))
  else
    failed=$((failed + 1))
  fi
  echo "mutants: $id $verdict"
done

# The requirement allows two waivers
if [ -f "$waivers" ] && [ "$(grep -c . "$waivers")" -gt 2 ]; then
  echo "mutants: $waivers holds more than two waivers"
  failed=$((failed + 1))
fi

skipped=$((equivalent + waived))
echo "mutants: $killed killed, $equivalent equivalent, $waived waived, $failed survived or not run"
echo "$killed passed, $failed failed, $skipped skipped"
[ "$failed" -eq 0 ]
