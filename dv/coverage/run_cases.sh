#!/usr/bin/env bash
# Directed and random cases written for coverage, run in the suite's testbench build of one size
#   dv/coverage/run_cases.sh full|reduced
# Environment as for dv/tb/run_tests.sh. BUILD_DIR names the build folder of the size's top entry.
set -u

size=${1:-}
case "$size" in
  full | reduced) ;;
  *)
    echo "usage: $0 full|reduced" >&2
    exit 2
    ;;
esac

root=$(cd "$(dirname "$0")/../.." && pwd)
here=$root/dv/coverage
build_dir=${BUILD_DIR:-$root/build/tb}
build_dir=$(mkdir -p "$build_dir" && cd "$build_dir" && pwd)
python=${PYTHON:-python3}
out=$build_dir/coverage_cases

# Random traffic runs at reduced size only, with errors, aborts and invalid descriptors
rm -rf "$out"
mkdir -p "$out"
random_seeds=()
if [ "$size" = reduced ]; then
  mapfile -t random_seeds < <(grep -v -E '^(#|[[:space:]]*$)' "$here/random_seeds.txt")
fi
if ! { "$python" "$here/mkcover.py" --out "$out/directed" &&
  if [ ${#random_seeds[@]} -gt 0 ]; then
    "$python" "$root/dv/model/mkrandom.py" --out "$out/random" --size reduced --small "${random_seeds[@]}"
  fi; } >"$out/generate.log" 2>&1; then
  tail -n 20 "$out/generate.log"
  echo "FAIL coverage case generation: see $out/generate.log"
  echo "0 passed, 1 failed"
  exit 1
fi

cases=("$here"/cases/*/ "$out"/directed/*/)
for seed in "${random_seeds[@]}"; do cases+=("$out/random/random_$seed"); done
SIZE_FILTER=1 BUILD_DIR=$build_dir exec bash "$root/dv/tb/run_tests.sh" "$size" "${cases[@]}"
