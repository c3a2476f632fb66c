#!/usr/bin/env bash
# draws one-line faults for the units given in units.tsv that have no rows yet, and appends them to mutants.tsv
# and pending.tsv; rows already in the table are never redrawn.
# With a unit, a class and a count (draw.sh em control 1) it adds that many rows to a unit that has rows, on lines
# that no row of the table holds yet.
set -euo pipefail
cd "$(dirname "$0")/../.."
dir=dv/mutants
table=$dir/mutants.tsv
pending=$dir/pending.tsv
extra_unit=${1:-}
extra_class=${2:-}
extra_count=${3:-}
if [ -n "$extra_unit" ]; then
  case "$extra_class" in control | data) ;; *) echo "class must be control or data"; exit 1 ;; esac
  [[ "$extra_count" =~ ^[1-9][0-9]*$ ]] || { echo "count must be a positive number"; exit 1; }
  grep -q "^$extra_unit	" "$dir/units.tsv" || { echo "unknown unit: $extra_unit"; exit 1; }
fi
[ -f "$pending" ] || printf 'id\treason\n' >"$pending"
[ -f "$table" ] || printf '# deliberate test bugs: each row is one fault applied to a copy of the tree by run.sh, never to the product\nid\tunit\tclass\tfile\tline\told\tnew\ttest\n' >"$table"

control_re='rst|state|valid|req|gnt|grant|ready|busy|done|enable|_en\b|we\b|last|stall|init|settle|commit|drain|count|ptr|phase|pend|arm'

# fixed operator list: pattern, replacement (literal text)
operators() {
  cat <<'OPS'
 == 	 != 
 != 	 == 
 && 	 || 
 || 	 && 
 < 	 <= 
 > 	 >= 
 + 	 - 
 - 	 + 
1'b1	1'b0
1'b0	1'b1
 & 	 | 
 | 	 & 
'0	'1
(!	(
OPS
}

# ids are never reused, also after a row has left the table
next_id=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ {n = substr($1, 2) + 0; if (n > top) top = n} END {print top + 1}' "$table")
while IFS=$'\t' read -r unit share test files; do
  [[ "$unit" == unit || -z "$unit" ]] && continue
  has_rows=0
  if awk -F'\t' -v u="$unit" '$1 ~ /^M[0-9]+$/ && $2 == u {found = 1} END {exit !found}' "$table"; then has_rows=1; fi
  if [ -n "$extra_unit" ]; then
    [ "$unit" = "$extra_unit" ] || continue
    [ "$has_rows" -eq 1 ] || { echo "$unit has no rows yet; draw it without arguments"; exit 1; }
    classes=$extra_class
  else
    [ "$has_rows" -eq 0 ] || continue
    classes="control data"
  fi
  for class in $classes; do
    if [ "$class" = control ]; then want=$(( (share + 1) / 2 )); else want=$(( share / 2 )); fi
    seed="kc-$unit-$class"
    if [ -n "$extra_unit" ]; then
      # a later draw gets a seed of its own, numbered by the rows that the unit and class already have
      want=$extra_count
      seed="$seed-$(awk -F'\t' -v u="$unit" -v c="$class" '$1 ~ /^M[0-9]+$/ && $2 == u && $3 == c' "$table" | wc -l)"
    fi
    # candidate lines: code lines with at least one applicable operator
    cand=$(for f in $files; do
      awk -v f="$f" '{ line = $0; sub(/\/\/.*/, "", line); sub(/^[ \t]+/, "", line) }
        line ~ /^[ \t]*$/ || line ~ /^[ \t]*(import|module|endmodule|package|localparam|parameter|typedef|input|output|`)/ { next }
        { printf "%s\t%d\t%s\n", f, NR, line }' "$f"
    done | while IFS=$'\t' read -r f n line; do
      if [ "$class" = control ] && ! grep -qiE "$control_re" <<<"$line"; then continue; fi
      if [ "$class" = data ] && grep -qiE "$control_re" <<<"$line"; then continue; fi
      # lines that a row already holds are not drawn again
      if awk -F'\t' -v f="$f" -v t="$line" '$1 ~ /^M[0-9]+$/ && $4 == f && $6 == t {found = 1} END {exit !found}' \
        "$table"; then continue; fi
      while IFS=$'\t' read -r pat rep; do
        if [[ "$line" == *"$pat"* ]]; then printf '%s\t%s\n' "$f" "$n"; break; fi
      done < <(operators)
    done)
    picked=$(shuf -n "$want" --random-source=<(yes "$seed") <<<"$cand")
    while IFS=$'\t' read -r f n; do
      [ -n "$f" ] || continue
      line=$(sed -n "${n}p" "$f" | sed 's/\/\/.*//; s/^[ \t]*//')
      ops=$(operators | while IFS=$'\t' read -r pat rep; do
        if [[ "$line" == *"$pat"* ]]; then printf '%s\t%s\n' "$pat" "$rep"; fi
      done)
      op=$(shuf -n 1 --random-source=<(yes "kc-$f-$n") <<<"$ops")
      pat=${op%%$'\t'*}; rep=${op#*$'\t'}
      old=$(sed -n "${n}p" "$f" | sed 's/^[ \t]*//')
      new=${old/"$pat"/"$rep"}
      if [ "$new" = "$old" ]; then echo "$f:$n: the operator leaves the text unchanged"; exit 1; fi
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$class" "$f" "$n" "$old" "$new" "$test" >>"$table"
      printf 'M%02d\tdrawn, first run not done\n' "$next_id" >>"$pending"
      next_id=$((next_id + 1))
    done <<<"$picked"
  done
done <"$dir/units.tsv"
echo "$(awk -F'\t' '$1 ~ /^M[0-9]+$/' "$table" | wc -l) rows in $table"
