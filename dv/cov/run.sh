#!/usr/bin/env bash
# runs the cases of make test on the coverage builds, merges their data and reports against the floor
set -uo pipefail
cd "$(dirname "$0")/../.."
dir=$(realpath -m "${1:-build/coverage}")
jobs=${2:-4}
min=${3:-90}
sims=${4:-}
others=${5:-}
bin=$dir/bin
run=$dir/run
data=$dir/data
[ -n "$sims" ] || { echo "coverage: no simulator given"; exit 1; }
rm -rf "$run" "$data" "$dir/annotate"
mkdir -p "$run" "$data"

# run_tests.sh calls these wrappers, which give every run its own data file and fail a run that wrote none
for sim in $sims; do
  [ -x "$bin/$sim" ] || { echo "coverage: $bin/$sim not built"; exit 1; }
  mkdir -p "$run/$(dirname "$sim")"
  cat >"$run/$sim" <<EOF
#!/usr/bin/env bash
name=\$(printf '%s' "$sim \$*" | tr -cs 'A-Za-z0-9=' '_')
file="$data/\$name.dat"
"$bin/$sim" "\$@" "+verilator+coverage+file+\$file" &
pid=\$!
trap 'kill \$pid 2>/dev/null' TERM INT
wait \$pid
rc=\$?
[ -s "\$file" ] || { echo "coverage: no data written to \$file"; exit 1; }
exit \$rc
EOF
  chmod +x "$run/$sim"
done
for other in $others; do
  mkdir -p "$run/$(dirname "$other")"
  ln -s "$bin/$other" "$run/$other"
done

# same cases and runner as make test
bash dv/run_tests.sh "$run" "$jobs" | tee "$dir/tests.log"
tests=${PIPESTATUS[0]}

# merge, annotate and report
shopt -s nullglob
files=("$data"/*.dat)
[ "${#files[@]}" -gt 0 ] || { echo "coverage: no data files"; exit 1; }
verilator_coverage --write "$dir/merged.dat" "${files[@]}" || exit 1
verilator_coverage --write-info "$dir/merged.info" "$dir/merged.dat" || exit 1
verilator_coverage --annotate "$dir/annotate" --annotate-min 1 "$dir/merged.dat" >/dev/null || exit 1
perl dv/cov/report.pl --min "$min" --exclusions dv/cov/exclusions --uncovered "$dir/uncovered.txt" \
  "$dir/merged.dat" | tee "$dir/report.txt"
report=${PIPESTATUS[0]}

[ "$tests" -eq 0 ] || echo "coverage: some runs failed, see $dir/tests.log"
[ "$tests" -eq 0 ] && [ "$report" -eq 0 ]
