#!/usr/bin/env bash
# merges the coverage data of the make test runs and reports it against the floor
set -uo pipefail
cd "$(dirname "$0")/../.."
dir=$(realpath -m "${1:-build/cov}")
min=${2:-90}
data=$dir/data
shopt -s nullglob
files=("$data"/*.dat)
[ "${#files[@]}" -gt 0 ] || { echo "coverage: no data files in $data"; exit 1; }
rm -rf "$dir/annotate"
verilator_coverage --write "$dir/merged.dat" "${files[@]}" || exit 1
verilator_coverage --write-info "$dir/merged.info" "$dir/merged.dat" || exit 1
verilator_coverage --annotate "$dir/annotate" --annotate-min 1 "$dir/merged.dat" >/dev/null || exit 1
perl dv/cov/report.pl --min "$min" --exclusions dv/cov/exclusions --uncovered "$dir/uncovered.txt" \
  "$dir/merged.dat" | tee "$dir/report.txt"
exit "${PIPESTATUS[0]}"
