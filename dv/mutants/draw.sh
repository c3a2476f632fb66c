#!/usr/bin/env bash
# draws one-line faults for the units given in units.tsv that have no rows yet, and appends them to mutants.tsv;
# rows already in the table are never redrawn
set -euo pipefail
cd "$(dirname "$0")/../.."
dir=dv/mutants
table=$dir/mutants.tsv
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
  if awk -F'\t' -v u="$unit" '$1 ~ /^M[0-9]+$/ && $2 == u {found = 1} END {exit !found}' "$table"; then continue; fi
  for class in control data; do
    if [ "$class" = control ]; then want=$(( (share + 1) / 2 )); else want=$(( share / 2 )); fi
    # candidate lines: code lines with at least one applicable operator
    cand=$(for f in $files; do
      awk -v f="$f" '{ line = $0; sub(/\/\/.*/, "", line); sub(/^[ \t]+/, "", line) }
        line ~ /^[ \t]*$/ || line ~ /^[ \t]*(import|module|endmodule|package|localparam|parameter|typedef|input|output|`)/ { next }
        { printf "%s\t%d\t%s\n", f, NR, line }' "$f"
    done | while IFS=$'\t' read -r f n line; do
      if [ "$class" = control ] && ! grep -qiE "$control_re" <<<"$line"; then continue; fi
      if [ "$class" = data ] && grep -qiE "$control_re" <<<"$line"; then continue; fi
      while IFS=$'\t' read -r pat rep; do
        if [[ "$line" == *"$pat"* ]]; then printf '%s\t%s\n' "$f" "$n"; break; fi
      done < <(operators)
    done)
    picked=$(shuf -n "$want" --random-source=<(yes "kc-$unit-$class") <<<"$cand")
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
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$class" "$f" "$n" "$old" "$new" "$test" >>"$table"
      next_id=$((next_id + 1))
    done <<<"$picked"
  done
done <"$dir/units.tsv"
echo "$(awk -F'\t' '$1 ~ /^M[0-9]+$/' "$table" | wc -l) rows in $table"
