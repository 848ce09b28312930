#!/usr/bin/env bash
# Generate random-traffic cases for the given seeds into the build folder and run them.
#   dv/tb/run_random.sh [--small] [--short] [--size full|reduced] SEED ...
# Environment as for run_tests.sh; the cases go to $RANDOM_CASES (default $BUILD_DIR/random_cases).
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build_dir=${BUILD_DIR:-$root/build/tb}
build_dir=$(mkdir -p "$build_dir" && cd "$build_dir" && pwd)
python=${PYTHON:-python3}
out=${RANDOM_CASES:-$build_dir/random_cases}

options=()
size=full
while [ $# -gt 0 ]; do
  case "$1" in
    --small | --short) options+=("$1") ;;
    --size)
      size=${2:-}
      shift
      ;;
    *) break ;;
  esac
  shift
done
if [ $# -eq 0 ] || { [ "$size" != full ] && [ "$size" != reduced ]; }; then
  echo "usage: $0 [--small] [--short] [--size full|reduced] SEED ..." >&2
  exit 2
fi

rm -rf "$out"
if ! "$python" "$root/dv/model/mkrandom.py" --out "$out" --size "$size" "${options[@]}" "$@" >"$build_dir/random_gen.log" 2>&1; then
  tail -n 20 "$build_dir/random_gen.log"
  echo "FAIL random case generation: see $build_dir/random_gen.log"
  echo "0 passed, 1 failed"
  exit 1
fi

cases=()
for seed in "$@"; do cases+=("$out/random_$seed"); done
BUILD_DIR=$build_dir exec bash "$root/dv/tb/run_tests.sh" "$size" "${cases[@]}"
