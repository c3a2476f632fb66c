#!/usr/bin/env bash
set -uo pipefail

# one row a unit from its layout check; fails unless every unit has a finished layout that passed
pnr_dir=$1
shift

printf '%-18s %-7s %7s %6s %9s %5s %9s %9s %9s %9s %8s %5s %7s %8s  %s\n' unit size cells macros "core um2" \
  util "setup WC" "hold BC" "setup BC" "hold WC" unrouted drc seconds "peak MB" result
status=0
for unit in "$@"; do
  dir=$pnr_dir/$unit
  if [[ -f $dir/figures.row ]] && grep -qx 'result: pass' "$dir/pnr_check.rpt"; then
    cat "$dir/figures.row"
  elif [[ -f $dir/figures.row ]]; then
    cat "$dir/figures.row"
    status=1
  elif [[ -f $dir/layout.done ]]; then
    printf '%-18s check did not finish, see %s\n' "$unit" "$dir/pnr_check.rpt"
    status=1
  elif [[ -f $dir/flow.log ]]; then
    printf '%-18s layout failed, see %s\n' "$unit" "$dir/flow.log"
    status=1
  else
    printf '%-18s not laid out\n' "$unit"
    status=1
  fi
done
exit $status
