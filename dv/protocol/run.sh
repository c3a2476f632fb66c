#!/usr/bin/env bash
# usage: dv/protocol/run.sh [build_dir]
set -euo pipefail

here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
root=$(cd "$here/../.." && pwd)
build=${1:-${BUILD_DIR:-$root/build/protocol}}
limit=${PROTOCOL_TIME_LIMIT:-300}
cc=${CC:-cc}

for tool in rumur "$cc" timeout realpath sed grep; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "FAIL: $tool not found" >&2
    exit 1
  fi
done

build=$(realpath -m "$build")
case "$build/" in
  "$root/dv/"*)
    echo "FAIL: build folder $build lies inside dv/" >&2
    exit 1
    ;;
esac
mkdir -p "$build"

compile() {
  local name=$1 source=$2
  rumur --quiet "$source" --output "$build/$name.c"
  "$cc" -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread
}

# sets status and seconds
verify() {
  local name=$1 start
  start=$(date +%s)
  status=0
  timeout "$limit" "$build/$name" >"$build/$name.log" 2>&1 || status=$?
  seconds=$(($(date +%s) - start))
}

explored() {
  grep -A 2 'State Space Explored' "$build/$1.log" | grep -o '[0-9]* states, [0-9]* rules fired' || echo "no state count"
}

# derive a configuration by replacing one constant line
variant() {
  local name=$1 pattern=$2 replacement=$3
  sed "s/^  $pattern$/  $replacement/" "$here/kc_pipe.m" >"$build/$name.m"
  if ! grep -q "^  $replacement$" "$build/$name.m"; then
    echo "FAIL: $name could not set '$replacement' in kc_pipe.m" >&2
    exit 1
  fi
}

failures=0

# models that must pass
for model in kc_commit kc_pipe; do
  compile "$model" "$here/$model.m"
  verify "$model"
  if [ "$status" -eq 0 ] && grep -q 'No error found' "$build/$model.log"; then
    echo "PASS: $model, $(explored "$model") in ${seconds} s"
  elif [ "$status" -eq 124 ]; then
    echo "FAIL: $model timed out after ${limit} s, see $build/$model.log"
    failures=$((failures + 1))
  else
    echo "FAIL: $model, see $build/$model.log"
    grep -v '^[[:space:]]*$' "$build/$model.log" | grep -A 1 'error trace for\|violated\|not hit' || true
    failures=$((failures + 1))
  fi
done

# configurations that must give a counterexample
expect_counterexample() {
  local name=$1 message=$2
  compile "$name" "$build/$name.m"
  verify "$name"
  if [ "$status" -eq 1 ] && grep -q "$message" "$build/$name.log"; then
    echo "PASS: $name, counterexample found as expected ($message) after $(explored "$name")"
  elif [ "$status" -eq 124 ]; then
    echo "FAIL: $name timed out after ${limit} s, see $build/$name.log"
    failures=$((failures + 1))
  else
    echo "FAIL: $name, expected counterexample '$message' not found, see $build/$name.log"
    failures=$((failures + 1))
  fi
}

variant kc_pipe_stash_early 'STASH_OFFSET: 1;' 'STASH_OFFSET: -1;'
expect_counterexample kc_pipe_stash_early 'lookup answer differs from the committed table of its epoch'

variant kc_pipe_no_hold 'RAW_HOLD: true;' 'RAW_HOLD: false;'
expect_counterexample kc_pipe_no_hold 'lookup answer differs from the committed table of its epoch'

if [ "$failures" -ne 0 ]; then
  echo "FAIL: $failures protocol check(s) failed"
  exit 1
fi
echo "PASS: all protocol checks"
