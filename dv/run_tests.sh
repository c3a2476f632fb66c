#!/usr/bin/env bash
# runs every listed test case in parallel and prints one closing line
set -u
build=${1:-build}
jobs=${2:-4}
cases=dv/tests/cases
logs=$build/logs
rm -rf "$logs"
mkdir -p "$logs"

run_one() {
  local build=$1 name=$2 cmd=$3
  local log="$build/logs/$name.log"
  if timeout 1800 bash -c "$cmd" >"$log" 2>&1; then
    echo "PASS $name"
  else
    echo "FAIL $name (rc $?)"
  fi
}
export -f run_one

{
  echo "model_selftest|$build/model/model_selftest"
  echo "unit_tmem|$build/unit_tmem/Vtb_tmem +verilator+rand+reset+2 +verilator+seed+1"
  echo "unit_upd_em|$build/unit_upd_em/Vtb_upd_em +verilator+rand+reset+2 +verilator+seed+1"
  echo "unit_upd_em_row1|$build/unit_upd_em_row1/Vtb_upd_em +verilator+rand+reset+2 +verilator+seed+1"
  grep -v '^\s*#' "$cases/unit.list" | awk 'NF>=2 {
    name = $1; $1 = ""; printf "%s|%s/%s\n", name, B, substr($0, 2) }' B="$build"
  for fill in 0 1 2; do
    echo "em_fill_$fill|$build/unit_upd_em/Vtb_upd_em +verilator+rand+reset+2 +verilator+seed+1 +fill=$fill"
  done
  grep -v '^\s*#' "$cases/top.list" | awk 'NF==2 {
    printf "%s_s%s|%s/tb/Vkc_alpm +test=%s +seed=%s +verilator+rand+reset+2 +verilator+seed+%s\n", $1, $2, B, $1, $2, $2 }' B="$build"
} | while IFS='|' read -r name cmd; do printf '%s\0%s\0' "$name" "$cmd"; done |
  xargs -0 -n 2 -P "$jobs" bash -c 'run_one "$0" "$1" "$2"' "$build" | sort >"$logs/summary"

known=$(grep -v '^\s*#' "$cases/known_fail.list" 2>/dev/null | awk 'NF {print $1}')
pass=0; fail=0; xfail=0
while read -r verdict name rest; do
  if grep -qx "$name" <<<"$known"; then
    if [ "$verdict" = FAIL ]; then xfail=$((xfail + 1)); echo "known issue, still failing: $name"
    else echo "known issue now passing: $name"; pass=$((pass + 1)); fi
    continue
  fi
  if [ "$verdict" = PASS ]; then pass=$((pass + 1)); else fail=$((fail + 1)); echo "failed: $name $rest (log $logs/$name.log)"; fi
done <"$logs/summary"
total=$(wc -l <"$logs/summary")
[ "$total" -gt 0 ] || { echo "no test ran"; exit 1; }
echo "known issues failing as listed: $xfail"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
