#!/usr/bin/env bash
# Prove planted faults equivalent to the design
# Usage: dv/mutants/prove_equiv.sh [id ...]; without ids every dv/mutants/equiv/*.eqy runs.
# Each config compares the module in rtl/ with the one in build/mutants/<id>/rtl/. A proof passes
# only when the equivalence tool reports PASS; a failed or undecided proof fails the run.
set -u
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
configs=dv/mutants/equiv
root=build/mutants
work=$root/equiv
jobs=${JOBS:-$(nproc)}
mkdir -p "$work"

# Make the mutant copy of rtl/ unless the run already left it
make_copy() {
  local id=$1 row file line old new
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "$row" ]; then
    echo "equiv: $id has no row in $table"
    return 1
  fi
  IFS=$'\t' read -r _ _ _ file line old new _ <<<"$row"
  if [ -f "$root/$id/$file" ] && [ "$(sed -n "${line}p" "$root/$id/$file")" = "$new" ]; then
    return 0
  fi
  if [ "$(sed -n "${line}p" "$file")" != "$old" ]; then
    line=$(OLD_TEXT="$old" awk -v want="$line" '
      $0 == ENVIRON["OLD_TEXT"] { d = NR - want; if (d < 0) d = -d; if (best == "" || d < bestd) { best = NR; bestd = d } }
      END { print best }' "$file")
    if [ -z "$line" ]; then
      echo "equiv: $id text of $file is no longer there"
      return 1
    fi
  fi
  echo "equiv: $id making the mutant copy"
  rm -rf "$root/$id/rtl"
  mkdir -p "$root/$id"
  cp -r rtl "$root/$id/"
  NEW_TEXT="$new" awk -v n="$line" 'NR == n { print ENVIRON["NEW_TEXT"]; next } { print }' \
    "$file" >"$root/$id/$file"
}

if [ $# -gt 0 ]; then
  ids=("$@")
else
  ids=()
  for cfg in "$configs"/*.eqy; do
    [ -e "$cfg" ] || continue
    ids+=("$(basename "$cfg" .eqy)")
  done
fi
if [ ${#ids[@]} -eq 0 ]; then
  echo "equiv: no proofs found in $configs"
  exit 1
fi

proved=0
failed=0
for id in "${ids[@]}"; do
  cfg=$configs/$id.eqy
  rm -f "$work/$id.verdict"
  if [ ! -f "$cfg" ]; then
    echo "equiv: $id has no proof $cfg"
    failed=$((failed + 1))
    continue
  fi
  if ! make_copy "$id"; then
    echo NOPROOF >"$work/$id.verdict"
    failed=$((failed + 1))
    continue
  fi

  # Run the proof and read its status from the work folder
  echo "equiv: $id running $cfg"
  eqy -j "$jobs" -f -d "$work/$id" "$cfg" >"$work/$id.log" 2>&1
  status=$?
  if [ $status -eq 0 ] && [ -f "$work/$id/PASS" ]; then
    echo PROVED >"$work/$id.verdict"
    echo "equiv: $id proved equivalent"
    proved=$((proved + 1))
  else
    verdict=UNKNOWN
    for s in FAIL ERROR TIMEOUT UNKNOWN; do
      if [ -f "$work/$id/$s" ]; then
        verdict=$s
        break
      fi
    done
    echo "$verdict" >"$work/$id.verdict"
    echo "equiv: $id not proved ($verdict), see $work/$id.log"
    failed=$((failed + 1))
  fi
done

echo "equiv: $proved proved, $failed not proved"
[ "$failed" -eq 0 ]
