#!/usr/bin/env bash
# runs every case of a suite in parallel and prints one closing line
#   dv/run_tests.sh BUILD JOBS [ci|targets] [COVERAGE_DATA_DIR]
# ci runs unit.list and top.list, targets runs targets.list. With a coverage folder, every simulator run writes
# its own coverage data file there, and a run that wrote none fails.
set -u
build=$(realpath -m "${1:-build}")
jobs=${2:-4}
suite=${3:-ci}
cov=${4:-}
cases=dv/tests/cases
logs=$build/logs/$suite
rm -rf "$logs"
mkdir -p "$logs"
[ -z "$cov" ] || mkdir -p "$cov"

# a wall-clock guard ends a hung run; it is reported as a time-out and counts as a failure, never as a pass
case "$suite" in
  ci) guard=1800 ;;
  targets) guard=14400 ;;
  *) echo "unknown suite: $suite"; exit 1 ;;
esac

run_one() {
  local build=$1 logs=$2 cov=$3 guard=$4 name=$5 cmd=$6
  local log="$logs/$name.log" start=$SECONDS rc
  if [ -n "$cov" ] && [ "${cmd#*/V}" != "$cmd" ]; then
    rm -f "$cov/$name.dat"
    cmd="$cmd +verilator+coverage+file+$cov/$name.dat"
  fi
  timeout "$guard" bash -c "$cmd" >"$log" 2>&1
  rc=$?
  if [ "$rc" -eq 0 ] && [ -n "$cov" ] && [ "${cmd#*/V}" != "$cmd" ] && [ ! -s "$cov/$name.dat" ]; then
    echo "no coverage data written" >>"$log"
    rc=1
  fi
  case $rc in
    0) echo "PASS $name $((SECONDS - start))s" ;;
    124) echo "FAIL $name time-out after ${guard}s" ;;
    *) echo "FAIL $name rc $rc $((SECONDS - start))s" ;;
  esac
}
export -f run_one

# unit lines: name, binary under the build folder and its arguments; top lines: test name, seed, extra arguments
list_unit() {
  grep -v '^\s*#' "$1" | awk -v B="$build" 'NF >= 2 { name = $1; $1 = ""; printf "%s|%s/%s\n", name, B, substr($0, 2) }'
}
list_top() {
  grep -v '^\s*#' "$1" | awk -v B="$build" 'NF >= 2 { name = $1; seed = $2; $1 = ""; $2 = ""; extra = $0; gsub(/^ +/, "", extra)
    printf "%s_s%s|%s/tb/Vkc_alpm +test=%s +seed=%s +verilator+rand+reset+2 +verilator+seed+%s %s\n",
      name, seed, B, name, seed, seed, extra }'
}

{
  case "$suite" in
    ci)
      echo "model_selftest|$build/model/model_selftest"
      list_unit "$cases/unit.list"
      list_top "$cases/top.list"
      ;;
    targets)
      list_unit "$cases/targets.list"
      ;;
  esac
} | while IFS='|' read -r name cmd; do printf '%s\0%s\0' "$name" "$cmd"; done |
  xargs -0 -n 2 -P "$jobs" bash -c 'run_one "$0" "$1" "$2" "$3" "$4" "$5"' "$build" "$logs" "$cov" "$guard" |
  tee "$logs/progress" | sort >"$logs/summary"

known=$(grep -v '^\s*#' "$cases/known_fail.list" 2>/dev/null | awk 'NF {print $1}')
pass=0
fail=0
xfail=0
while read -r verdict name rest; do
  if grep -qx "$name" <<<"$known"; then
    if [ "$verdict" = FAIL ]; then
      xfail=$((xfail + 1))
      echo "known issue, still failing: $name $rest"
    else
      echo "known issue now passing: $name"
      pass=$((pass + 1))
    fi
    continue
  fi
  if [ "$verdict" = PASS ]; then
    pass=$((pass + 1))
  else
    fail=$((fail + 1))
    echo "failed: $name $rest (log $logs/$name.log)"
  fi
done <"$logs/summary"
total=$(wc -l <"$logs/summary")
[ "$total" -gt 0 ] || { echo "no test ran"; exit 1; }
echo "longest runs: $(sort -t' ' -k3 -rn <(awk '{ t = $NF; sub(/s$/, "", t); print $1, $2, t }' "$logs/summary") |
  head -5 | awk '{ printf "%s %ss, ", $2, $3 }')"
echo "known issues failing as listed: $xfail"
echo "$suite: $pass passed, $fail failed"
[ "$fail" -eq 0 ]
