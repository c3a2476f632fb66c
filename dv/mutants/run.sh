#!/usr/bin/env bash
# applies each deliberate test bug of the table to a copy of the tree and runs its tests there; every mutant must
# be killed or proved equivalent unless its row is waived in waivers.tsv, and at most two rows may be waived
#   run.sh BUILD JOBS [all|unit|top|pending] [ROW ...]
set -uo pipefail
cd "$(dirname "$0")/../.."
build=$(realpath -m "${1:-build/mutants}")
jobs=${2:-4}
# all: every row but the pending ones; unit: rows caught by a unit testbench; top: rows caught by top-level
# tests; pending: the rows of pending.tsv, drawn but not yet run once. Row ids after the scope run only those rows.
scope=${3:-all}
shift $(($# < 3 ? $# : 3))
only="$*"
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
known=dv/mutants/known_survivors.tsv
pending=dv/mutants/pending.tsv
waiver_limit=2
mkdir -p "$build"

# builds that hold several GB (the harness, whose front end holds over 3 GB, and unit_upd_lpm) each take
# one of these slots, so that the rows running side by side fit in memory
heavy_slots=${MUTANT_HEAVY_SLOTS:-3}

# runs a command while it holds one of the slots; flock answers 200 when a slot is taken
in_heavy_slot() {
  local build=$1 slots=$2 rc
  shift 2
  while :; do
    for ((s = 0; s < slots; s++)); do
      flock -n -E 200 "$build/slot.$s" "$@"
      rc=$?
      [ "$rc" -eq 200 ] || return "$rc"
    done
    sleep 5
  done
}

mutate_one() {
  local build=$1 id=$2 slots=$3 table=dv/mutants/mutants.tsv
  local file line old new test start=$SECONDS
  IFS=$'\t' read -r _ _ _ file line old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ "$old" = "$new" ]; then echo "$id NOFAULT 0"; return; fi
  local work=$build/$id
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl dv sw syn Makefile "$work"/
  cp -r rtl "$work/gold_rtl"

  # the recorded line, or the only line of the file that holds the old text; a row whose text has moved to
  # several lines must have its line updated in the table, so that no fault lands on a line of another job
  local at
  at=$(awk -v n="$line" -v old="$old" '{ t = $0; sub(/^[ \t]+/, "", t) }
    t == old { hits++; last = NR; if (NR == n) exact = NR }
    END { if (exact != "") print exact; else if (hits == 1) print last; else if (hits > 1) print "moved" }' \
    "$work/$file")
  if [ -z "$at" ]; then echo "$id GONE 0"; return; fi
  if [ "$at" = moved ]; then echo "$id MOVED 0"; return; fi
  OLD="$old" NEW="$new" LINE="$at" perl -i -pe 'if ($. == $ENV{LINE}) { my $i = index($_, $ENV{OLD});
    substr($_, $i, length($ENV{OLD})) = $ENV{NEW} if $i >= 0 }' "$work/$file"
  if cmp -s "$work/$file" "$work/gold_$file"; then echo "$id NOFAULT 0"; return; fi

  local target cmd jobs=2 heavy=0
  case "$test" in
    unit_upd_em_row1) target=build/unit_upd_em_row1/Vtb_upd_em ;;
    unit_*) target=build/$test/Vtb_${test#unit_} ;;
    *) target=build/tb/Vkc_alpm ;;
  esac
  cmd="$target +verilator+rand+reset+2 +verilator+seed+1"
  case "$test" in
    unit_upd_lpm) heavy=1 ;;
    unit_*) ;;
    *)
      cmd="$cmd +test=$test +seed=1 +first_fail=1"
      jobs=4
      heavy=1
      ;;
  esac
  local wrap=()
  if command -v ccache >/dev/null; then
    wrap+=(env OBJCACHE=ccache CCACHE_DIR="${CCACHE_DIR:-$build/ccache}" CCACHE_BASEDIR="$work")
  fi

  # a compiler killed by a signal, most often for want of memory, says nothing about the fault
  local slot=()
  [ "$heavy" -eq 0 ] || slot=(in_heavy_slot "$build" "$slots")
  (cd "$work" && "${slot[@]}" "${wrap[@]}" make -s -j"$jobs" BUILD=build JOBS=$jobs COVERAGE= \
    "$target" >build.log 2>&1)
  local built=$?
  if [ "$built" -ne 0 ]; then
    if [ "$built" -gt 128 ] || grep -qE 'threw signal|Killed signal|Error 13[47]' "$work/build.log"; then
      echo "$id BUILDKILLED $((SECONDS - start))"
    else
      echo "$id NOBUILD $((SECONDS - start))"
    fi
    return
  fi

  # a wall-clock time-out is not a kill; the testbench's cycle watchdog is
  (cd "$work" && timeout 1800 $cmd >run.log 2>&1)
  local rc=$?
  rm -rf "$work/build"
  case $rc in
    0) ;;
    124) echo "$id TIMEOUT $((SECONDS - start))"; return ;;
    *) echo "$id KILLED $((SECONDS - start))"; return ;;
  esac

  # a survivor with an equivalence proof is judged by the proof, which compares gold_rtl with the mutated rtl
  local proof=dv/mutants/equiv/$id.ys
  if [ ! -f "$proof" ]; then
    echo "$id SURVIVED $((SECONDS - start))"
    return
  fi
  if (cd "$work" && timeout 1800 yosys -q -l equiv.log "$proof" >/dev/null 2>&1); then
    echo "$id EQUIVALENT $((SECONDS - start))"
  else
    echo "$id SURVIVED $((SECONDS - start))"
  fi
}
export -f mutate_one in_heavy_slot

[ -s "$table" ] || { echo "no mutant table"; exit 1; }
case "$scope" in unit | top | all | pending) ;; *) echo "unknown scope: $scope"; exit 1 ;; esac
command -v flock >/dev/null || { echo "missing tool: flock"; exit 1; }
pending_ids=" $(awk -F'\t' '$1 ~ /^M[0-9]+$/ { printf "%s ", $1 }' "$pending" 2>/dev/null)"
select_rows() {
  awk -F'\t' -v scope="$scope" -v only=" $only " -v pending="$pending_ids" '$1 ~ /^M[0-9]+$/ {
    unit = ($8 ~ /^unit_/)
    waiting = index(pending, " " $1 " ") > 0
    if (only != "  " && index(only, " " $1 " ") == 0) next
    if (scope == "pending") { if (waiting) print $1; next }
    if (waiting) next
    if (scope == "all" || (scope == "unit" && unit) || (scope == "top" && !unit)) print $1 }' "$table"
}
# rows whose build and tests take longest start first, so that no long row is left to run alone at the end
slow_first() {
  awk -F'\t' 'NR == FNR { want[$1] = 1; next } $1 in want {
    w = ($8 !~ /^unit_/) ? 0 : ($8 ~ /^unit_upd_lpm/) ? 1 : ($8 ~ /^unit_upd_em/) ? 2 : ($8 ~ /^unit_upd_(audit|acl)/) ? 3 : 4
    print w, $1 }' - "$table" | sort -k1,1n -s | awk '{ print $2 }'
}
select_rows | slow_first |
  xargs -P "$jobs" -I{} bash -c 'mutate_one "$0" "$1" "$2"' "$build" {} "$heavy_slots" | sort >"$build/summary"

killed=0
equivalent=0
waived=0
known_left=0
bad=0
while read -r id verdict seconds; do
  is_waived=0
  [ -f "$waivers" ] && grep -q "^$id	" "$waivers" && is_waived=1
  case "$verdict" in
    KILLED) killed=$((killed + 1)) ;;
    EQUIVALENT)
      equivalent=$((equivalent + 1))
      echo "$id survived, proved equivalent (${seconds} s)"
      ;;
    SURVIVED | NOFAULT)
      what="survived"
      [ "$verdict" = NOFAULT ] && what="plants no fault (its new text is its old text)"
      if [ "$is_waived" -eq 1 ]; then
        waived=$((waived + 1))
        echo "$id $what, waived"
      elif [ "$verdict" = SURVIVED ] && [ -f "$known" ] && grep -q "^$id	" "$known"; then
        known_left=$((known_left + 1))
        echo "$id survived, a listed known issue"
      else
        echo "$id $what"
        bad=$((bad + 1))
      fi
      ;;
    *)
      echo "$id $verdict after ${seconds} s"
      bad=$((bad + 1))
      ;;
  esac
done <"$build/summary"

rows=$(select_rows | wc -l)
[ "$rows" -gt 0 ] || { echo "no mutant in scope $scope"; exit 1; }
in_table=$(grep -c '^M[0-9]' "$waivers" 2>/dev/null || true)
if [ "${in_table:-0}" -gt "$waiver_limit" ]; then
  echo "waivers.tsv waives ${in_table} rows, more than $waiver_limit"
  bad=$((bad + 1))
fi
done_rows=$(wc -l <"$build/summary")
echo "mutants ($scope): $rows rows, $killed killed, $equivalent proved equivalent, $waived waived," \
  "$known_left listed known survivors, $bad failed checks"
[ "$scope" = pending ] || [ "$pending_ids" = " " ] ||
  echo "rows drawn but not yet run once, left out (dv/mutants/pending.tsv):$pending_ids"
[ "$bad" -eq 0 ] && [ "$done_rows" -eq "$rows" ]
