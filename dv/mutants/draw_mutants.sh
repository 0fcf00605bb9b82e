#!/usr/bin/env bash
# Draw planted-fault lines for one unit and append them to the mutant table
# usage: draw_mutants.sh UNIT CLASS COUNT TEST FILE...   (CLASS: control or data)
set -euo pipefail
cd "$(dirname "$0")/../.."
unit=$1
class=$2
count=$3
test=$4
shift 4
table=dv/mutants/mutants.tsv
seed_file=build/mutants/seed.$unit.$class
mkdir -p build/mutants
[ -f "$table" ] || printf 'id\tunit\tclass\tfile\tline\told\tnew\ttest\n' >"$table"

# Fixed random source, so a draw can be repeated
{ yes "rosella-dcoh-$unit-$class" | head -c 65536 >"$seed_file"; } || true

# Candidate lines: logic statements only, no declarations, comments or assertions
candidates=$(for f in "$@"; do
  awk -v f="$f" -v class="$class" '
    /`ifndef SYNTHESIS/ { skip = 1 }
    /`endif/ { skip = 0; next }
    skip { next }
    /^[[:space:]]*\/\// { next }
    /assert property|assume property|cover property|\$error|\$fatal/ { next }
    /^[[:space:]]*(logic|input|output|localparam|parameter|typedef|import|module|endmodule|function|endfunction)([[:space:]]|$)/ { next }
    !/(<=|=|\?|==|!=|&&|\|\|)/ { next }
    { ctl = ($0 ~ /if \(|case|valid|ready|state|busy|done|grant|take|_en[^a-z_0-9]|_nxt =|pending|full|empty/) }
    (class == "control" && ctl) || (class == "data" && !ctl) { printf "%s\t%d\n", f, NR }
  ' "$f"
done | shuf --random-source="$seed_file")

# Rows removed from the table leave their IDs unused
next_id=$(( $(tail -n +2 "$table" | cut -f1 | tr -d M | sed 's/^0*//' | sort -n | tail -1) + 1 ))
drawn=0

# Fixed operator list, first that applies wins
mutate() {
  local text=$1
  local out
  for rule in 's/==/!=/' 's/!=/==/' 's/&&/||/' 's/||/\&\&/' "s/1'b1/1'b0/" "s/1'b0/1'b1/" \
              's/ + 1/ - 1/' 's/ - 1/ + 1/' 's/if (!/if (/' 's/if (/if (!/' 's/ & / | /' 's/ | / \& /' \
              's/ >= / > /' 's/ < / <= /' 's/ ? / ? ~/'; do
    out=$(printf '%s' "$text" | sed -e "$rule")
    if [ "$out" != "$text" ]; then
      printf '%s' "$out"
      return 0
    fi
  done
  return 1
}

while IFS=$'\t' read -r file line; do
  [ "$drawn" -lt "$count" ] || break
  old=$(sed -n "${line}p" "$file")
  if new=$(mutate "$old"); then
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$class" "$file" "$line" "$old" "$new" "$test" >>"$table"
    echo "mutants: M$(printf %02d $next_id) $file:$line"
    next_id=$((next_id + 1))
    drawn=$((drawn + 1))
  fi
done <<<"$candidates"
