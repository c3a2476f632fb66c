#!/usr/bin/env bash
# applies each deliberate test bug of the table to a copy of the tree and runs its tests there; every mutant must
# be killed unless its row is waived in waivers.tsv
set -uo pipefail
cd "$(dirname "$0")/../.."
build=$(realpath -m "${1:-build/mutants}")
jobs=${2:-4}
# unit: rows caught by a unit testbench; top: rows caught by top-level tests, each of which needs its own harness
# build; all: both; pending: the rows of pending.tsv, drawn but not yet run once, which the other scopes leave out.
# Row ids after the scope run only those rows.
scope=${3:-all}
shift $(($# < 3 ? $# : 3))
only="$*"
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
known=dv/mutants/known_survivors.tsv
pending=dv/mutants/pending.tsv
mkdir -p "$build"

mutate_one() {
  local build=$1 id=$2 table=dv/mutants/mutants.tsv
  local file line old new test
  IFS=$'\t' read -r _ _ _ file line old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ "$old" = "$new" ]; then echo "$id NOFAULT"; return; fi
  local work=$build/$id
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl dv sw syn Makefile "$work"/
  cp -r rtl "$work/gold_rtl"

  # the recorded line, or after edits above it the nearest line that still holds the old text
  local at
  at=$(awk -v n="$line" -v old="$old" '{ t = $0; sub(/^[ \t]+/, "", t) }
    t == old { d = NR - n; if (d < 0) d = -d; if (best == "" || d < bestd) { best = NR; bestd = d } }
    END { if (best != "") print best }' "$work/$file")
  if [ -z "$at" ]; then echo "$id GONE"; return; fi
  OLD="$old" NEW="$new" LINE="$at" perl -i -pe 'if ($. == $ENV{LINE}) { my $i = index($_, $ENV{OLD});
    substr($_, $i, length($ENV{OLD})) = $ENV{NEW} if $i >= 0 }' "$work/$file"

  local target cmd jobs=2
  local wrap=()
  case "$test" in
    unit_upd_em_row1) target=build/unit_upd_em_row1/Vtb_upd_em ;;
    unit_*) target=build/$test/Vtb_${test#unit_} ;;
    *) target=build/tb/Vkc_alpm ;;
  esac
  cmd="$target +verilator+rand+reset+2 +verilator+seed+1"
  case "$test" in
    unit_*) ;;
    *)
      cmd="$cmd +test=$test +seed=1 +first_fail=1"
      jobs=4
      # HARNESS_LOCK is a command that holds a machine-wide slot for a harness build while it runs
      [ -n "${HARNESS_LOCK:-}" ] && read -r -a wrap <<<"$HARNESS_LOCK"
      ;;
  esac
  if command -v ccache >/dev/null; then
    wrap+=(env OBJCACHE=ccache CCACHE_DIR="${CCACHE_DIR:-$build/ccache}" CCACHE_BASEDIR="$work")
  fi

  # a compiler killed by a signal, most often for want of memory, says nothing about the fault
  (cd "$work" && "${wrap[@]}" make -s BUILD=build JOBS=$jobs TB_OPT=-O0 COVERAGE= "$target" >build.log 2>&1)
  local built=$?
  if [ "$built" -ne 0 ]; then
    if [ "$built" -gt 128 ] || grep -qE 'threw signal|Killed signal|Error 13[47]' "$work/build.log"; then
      echo "$id BUILDKILLED"
    else
      echo "$id NOBUILD"
    fi
    return
  fi
  # a wall-clock time-out is not a kill; the testbench's cycle watchdog is
  (cd "$work" && timeout 900 $cmd >run.log 2>&1)
  local rc=$?
  rm -rf "$work/build"
  case $rc in
    0) ;;
    124) echo "$id TIMEOUT"; return ;;
    *) echo "$id KILLED"; return ;;
  esac

  # a survivor with an equivalence proof is judged by the proof, which compares gold_rtl with the mutated rtl
  local proof=dv/mutants/equiv/$id.ys
  if [ ! -f "$proof" ]; then
    echo "$id SURVIVED"
    return
  fi
  if (cd "$work" && timeout 1800 yosys -q -l equiv.log "$proof" >/dev/null 2>&1); then
    echo "$id EQUIVALENT"
  else
    echo "$id SURVIVED"
  fi
}
export -f mutate_one

[ -s "$table" ] || { echo "no mutant table"; exit 1; }
case "$scope" in unit | top | all | pending) ;; *) echo "unknown scope: $scope"; exit 1 ;; esac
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
# rows whose testbench takes longest start first, so that no long row is left to run alone at the end
slow_first() {
  awk -F'\t' 'NR == FNR { want[$1] = 1; next } $1 in want {
    w = ($8 ~ /^unit_upd_lpm/) ? 0 : ($8 ~ /^unit_upd_em/) ? 1 : ($8 ~ /^unit_upd_(audit|acl)/) ? 2 : 3
    print w, $1 }' - "$table" | sort -k1,1n -s | awk '{ print $2 }'
}
select_rows | slow_first |
  xargs -P "$jobs" -I{} bash -c 'mutate_one "$0" "$1"' "$build" {} | sort >"$build/summary"

killed=0
equivalent=0
nofault=0
bad=0
while read -r id verdict; do
  case "$verdict" in
    KILLED) killed=$((killed + 1)) ;;
    NOFAULT)
      nofault=$((nofault + 1))
      echo "$id plants no fault (its new text is its old text), not run and not counted"
      ;;
    EQUIVALENT)
      equivalent=$((equivalent + 1))
      echo "$id survived, proved equivalent"
      ;;
    SURVIVED)
      if [ -f "$waivers" ] && grep -q "^$id	" "$waivers"; then
        echo "$id survived, waived"
      elif [ -f "$known" ] && grep -q "^$id	" "$known"; then
        echo "$id survived, a listed known issue"
      else
        echo "$id survived"
        bad=$((bad + 1))
      fi
      ;;
    *)
      echo "$id $verdict"
      bad=$((bad + 1))
      ;;
  esac
done <"$build/summary"
rows=$(select_rows | wc -l)
[ "$rows" -gt 0 ] || { echo "no mutant in scope $scope"; exit 1; }
echo "mutants ($scope): $((rows - nofault)) run, $killed killed, $equivalent proved equivalent"
[ "$scope" = pending ] || [ "$pending_ids" = " " ] ||
  echo "rows drawn but not yet run once, left out (dv/mutants/pending.tsv):$pending_ids"
[ "$bad" -eq 0 ] && [ "$(wc -l <"$build/summary")" -eq "$rows" ]
