#!/usr/bin/env bash
set -euo pipefail

# one row a netlist: every child of the top, then the linked top with the children counted in. the exit status
# is 1 where a netlist has a failing endpoint or a report lacks its totals.
units_dir=$1
top_dir=$2
top=$3
shift 3
parts=("$@")
status=0

slack() {
  local value failing
  value=$(sed -n "s/^worst slack $2 //p" "$1")
  failing=$(sed -n 's/^failing endpoints: //p' "$1")
  if [[ -z $value || $failing != 0 ]]; then
    status=1
  fi
  echo "${value:-none} (${failing:-none})"
}

row() {
  local name=$1 stats=$2 slow=$3 fast=$4 seconds=$5
  local size
  size=$(bash syn/summary.sh "$stats" | sed 's/ um2$//; s/[a-z]* //g; s/,/ /g')
  # shellcheck disable=SC2086
  printf '%-18s %8s %9s %8s %6s %9s %18s %18s\n' "$name" "$seconds" $size "$(slack "$slow" max)" \
    "$(slack "$fast" min)"
}

printf '%-18s %8s %9s %8s %6s %9s %18s %18s\n' netlist seconds cells flops macros "area um2" \
  "setup ps (fail)" "hold ps (fail)"
all_stats="$top_dir/reports/asap7/$top/base/synth_stat.txt"
for part in "${parts[@]}"; do
  dir=$units_dir/$part
  stats=$dir/reports/asap7/$part/base/synth_stat.txt
  all_stats="$all_stats $stats"
  row "$part" "$stats" "$dir/sta_slow.rpt" "$dir/sta_fast.rpt" "$(cat "$dir/seconds")"
done
row "$top linked" "$all_stats" "$top_dir/sta_slow.rpt" "$top_dir/sta_fast.rpt" "$(cat "$top_dir/seconds")"
exit $status
