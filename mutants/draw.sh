#!/usr/bin/env bash
# Draws mutant lines from the RTL and appends them to table.tsv.
# Usage: mutants/draw.sh UNIT COUNT_CONTROL COUNT_DATA SEED
set -euo pipefail
cd "$(dirname "$0")/.."

unit=$1
n_control=$2
n_data=$3
seed=$4
table=mutants/table.tsv

# Operators in a fixed order: the first one that applies to a drawn line is used.
operators=(
  's/ == / != /'
  's/ != / == /'
  's/ && / || /'
  's/ || / \&\& /'
  's/ <= \([^;]*\) + 1/ <= \1 + 2/'
  's/ + / - /'
  's/ - / + /'
  's/ < / <= /'
  's/ >= / > /'
  's/ > / >= /'
  "s/1'b1/1'b0/"
  "s/1'b0/1'b1/"
  's/!\([a-z_(]\)/\1/'
  's/ & / | /'
  's/ | / \& /'
)

rng() { openssl enc -aes-256-ctr -pass pass:"$1" -nosalt </dev/zero 2>/dev/null; }

# Candidate lines: statements in module bodies, assertions and declarations excluded.
candidates() {
  for f in rtl/pdl_"$unit".sv rtl/pdl_"$unit"_*.sv; do
    [ -f "$f" ] || continue
    awk -v file="$f" '
      /ifndef SYNTHESIS/ { skip = 1 }
      /endif/ && skip { skip = 0; next }
      skip { next }
      /^[[:space:]]*\/\// { next }
      /^[[:space:]]*(logic|input|output|localparam|parameter|typedef|import|for \()/ { next }
      /(<=|=|\?|if \()/ { printf "%s\t%d\t%s\n", file, NR, $0 }
    ' "$f"
  done
}

is_control() {
  grep -Eq 'if \(|valid|ready|state|stall|take|commit|err|pending|full|empty|grant|count|ptr|_q <= .*_q' <<<"$1"
}

mutate() {
  local line=$1 op new
  for op in "${operators[@]}"; do
    new=$(sed "$op" <<<"$line")
    if [ "$new" != "$line" ]; then
      printf '%s' "$new"
      return 0
    fi
  done
  return 1
}

[ -f "$table" ] || printf 'id\tunit\tkind\tfile\told\tnew\ttest\toccurrence\n' >"$table"
next_id=$(($(wc -l <"$table")))

pick() {
  local kind=$1 want=$2 got=0
  while IFS=$'\t' read -r file lineno text; do
    [ "$got" -lt "$want" ] || break
    if [ "$kind" = control ] && ! is_control "$text"; then continue; fi
    if [ "$kind" = data ] && is_control "$text"; then continue; fi
    old=$(sed 's/^[[:space:]]*//' <<<"$text")
    grep -qF -- "$old" "$table" && continue
    [ "$(grep -cF -- "$text" "$file")" -eq 1 ] || continue
    new=$(mutate "$text") || continue

    # The table keeps the line without its indent, which other lines may
    # contain, so the row also names which of those lines was drawn
    total=$(grep -cF -- "$old" "$file")
    nth=$(grep -nF -- "$old" "$file" | cut -d: -f1 | grep -nx "$lineno" | cut -d: -f1)
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$kind" "$file" \
      "$old" "$(sed 's/^[[:space:]]*//' <<<"$new")" "-" "$nth/$total" >>"$table"
    next_id=$((next_id + 1))
    got=$((got + 1))
  done < <(candidates | shuf --random-source=<(rng "$seed-$kind"))
  [ "$got" -eq "$want" ] || echo "only $got $kind lines drawn for $unit" >&2
}

pick control "$n_control"
pick data "$n_data"
