#!/usr/bin/env bash
# merges every coverage data file of a folder and reports against the floor
set -uo pipefail
cd "$(dirname "$0")/../.."
data=${1:?usage: run.sh DATA_DIR [OUT_DIR] [MIN]}
out=$(realpath -m "${2:-$data/..}")
min=${3:-90}
[ -d "$data" ] || { echo "coverage: no data folder $data"; exit 1; }

shopt -s nullglob
files=("$data"/*.dat)
[ "${#files[@]}" -gt 0 ] || { echo "coverage: no data files in $data"; exit 1; }
echo "coverage: merging ${#files[@]} data files from $data"

# merge, annotate and report
mkdir -p "$out"
rm -rf "$out/annotate"
verilator_coverage --write "$out/merged.dat" "${files[@]}" || exit 1
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" || exit 1
verilator_coverage --annotate "$out/annotate" --annotate-min 1 "$out/merged.dat" >/dev/null || exit 1
perl dv/cov/report.pl --min "$min" --exclusions dv/cov/exclusions --uncovered "$out/uncovered.txt" \
  "$out/merged.dat" | tee "$out/report.txt"
exit "${PIPESTATUS[0]}"
