#!/usr/bin/env bash
# applies each mutant of the table to a copy of the tree and runs its test there; every mutant must be killed
# unless its row is waived in waivers.tsv
set -uo pipefail
cd "$(dirname "$0")/../.."
build=$(realpath -m "${1:-build/mutants}")
jobs=${2:-4}
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
mkdir -p "$build"

mutate_one() {
  local build=$1 id=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local work=$build/$id
  rm -rf "$work"; mkdir -p "$work"
  cp -r rtl dv sw Makefile "$work"/
  local got
  got=$(sed -n "${line}p" "$work/$file" | sed 's/^[ \t]*//')
  if [ "$got" != "$old" ]; then echo "$id GONE line no longer matches"; return; fi
  OLD="$old" NEW="$new" LINE="$line" perl -i -pe 'if ($. == $ENV{LINE}) { my $i = index($_, $ENV{OLD}); substr($_, $i, length($ENV{OLD})) = $ENV{NEW} if $i >= 0 }' "$work/$file"
  local target cmd
  case "$test" in
    unit_tmem) target=build/unit_tmem/Vtb_tmem; cmd="$target +verilator+rand+reset+2" ;;
    unit_upd_em) target=build/unit_upd_em/Vtb_upd_em; cmd="$target +verilator+rand+reset+2" ;;
    unit_upd_em_row1) target=build/unit_upd_em_row1/Vtb_upd_em; cmd="$target +verilator+rand+reset+2" ;;
    *) target=build/tb/Vkc_alpm; cmd="$target +test=$test +seed=1 +verilator+rand+reset+2 +verilator+seed+1" ;;
  esac
  if ! (cd "$work" && OBJCACHE=ccache CCACHE_DIR="$build/ccache" CCACHE_BASEDIR="$work" \
        make -s BUILD=build JOBS=2 "$target" >build.log 2>&1); then echo "$id NOBUILD"; return; fi
  if (cd "$work" && timeout 900 $cmd >run.log 2>&1); then echo "$id SURVIVED"; else echo "$id KILLED"; fi
  rm -rf "$work/build/tb/"*.o "$work/build/tb/"*.cpp
}
export -f mutate_one

[ -s "$table" ] || { echo "no mutant table"; exit 1; }
awk -F'\t' 'NR > 1 {printf "%s\0%s\0%s\0%s\0%s\0%s\0", $1, $4, $5, $6, $7, $8}' "$table" |
  xargs -0 -n 6 -P "$jobs" bash -c 'mutate_one "$0" "$1" "$2" "$3" "$4" "$5" "$6"' "$build" | sort >"$build/summary"

killed=0; bad=0
while read -r id verdict rest; do
  case "$verdict" in
    KILLED) killed=$((killed + 1)) ;;
    SURVIVED)
      if [ -f "$waivers" ] && grep -q "^$id	" "$waivers"; then echo "$id survived, waived"; else echo "$id survived"; bad=$((bad + 1)); fi ;;
    *) echo "$id $verdict $rest"; bad=$((bad + 1)) ;;
  esac
done <"$build/summary"
rows=$(($(wc -l <"$table") - 1))
echo "mutants: $rows run, $killed killed"
[ "$bad" -eq 0 ] && [ "$(wc -l <"$build/summary")" -eq "$rows" ]
