#!/usr/bin/env bash
# Generate random-traffic cases for the given seeds into the build folder and run them.
#   dv/tb/run_random.sh [--small] SEED ...
# Environment as for run_tests.sh; the cases go to $BUILD_DIR/random_cases.
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build_dir=${BUILD_DIR:-$root/build/tb}
build_dir=$(mkdir -p "$build_dir" && cd "$build_dir" && pwd)
python=${PYTHON:-python3}
out=$build_dir/random_cases

small=()
if [ "${1:-}" = --small ]; then
  small=(--small)
  shift
fi
if [ $# -eq 0 ]; then
  echo "usage: $0 [--small] SEED ..." >&2
  exit 2
fi

rm -rf "$out"
if ! "$python" "$root/dv/model/mkrandom.py" --out "$out" "${small[@]}" "$@" >"$build_dir/random_gen.log" 2>&1; then
  tail -n 20 "$build_dir/random_gen.log"
  echo "FAIL random case generation: see $build_dir/random_gen.log"
  echo "0 passed, 1 failed"
  exit 1
fi

cases=()
for seed in "$@"; do cases+=("$out/random_$seed"); done
BUILD_DIR=$build_dir exec bash "$root/dv/tb/run_tests.sh" full "${cases[@]}"
