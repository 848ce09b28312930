#!/usr/bin/env bash
# Run the reduced error and abort cases at other memory timings, once per seed.
#   dv/tb/run_timing.sh POINTS SEED ...   (POINTS as for timing_variants.py, for example lat4,lat60,press)
# Environment as for run_tests.sh; the variants go to $BUILD_DIR/timing_cases.
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build_dir=${BUILD_DIR:-$root/build/tb}
build_dir=$(mkdir -p "$build_dir" && cd "$build_dir" && pwd)
python=${PYTHON:-python3}
out=$build_dir/timing_cases

if [ $# -lt 2 ]; then
  echo "usage: $0 POINTS SEED ..." >&2
  exit 2
fi
points=$1
shift

rm -rf "$out"
if ! "$python" "$root/dv/tb/timing_variants.py" --out "$out" --points "$points" >"$build_dir/timing_gen.log" 2>&1; then
  tail -n 20 "$build_dir/timing_gen.log"
  echo "FAIL timing variant generation: see $build_dir/timing_gen.log"
  echo "0 passed, 1 failed"
  exit 1
fi

# The first seed builds unless a finished build is reused, and the later seeds run on it
passed=0
failed=0
for seed in "$@"; do
  output=$(SEED=$seed BUILD_DIR=$build_dir bash "$root/dv/tb/run_tests.sh" reduced "$out"/*/)
  export REUSE_BUILD=1
  grep -v -E '^[0-9]+ passed, [0-9]+ failed$' <<<"$output" | sed -E "s/^(FAIL reduced\/[^ ]+)/\1 (seed $seed)/"
  counts=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' <<<"$output" | tail -n 1)
  if [ -z "$counts" ]; then
    echo "FAIL seed $seed: no result line"
    failed=$((failed + 1))
    continue
  fi
  passed=$((passed + $(cut -d' ' -f1 <<<"$counts")))
  failed=$((failed + $(cut -d' ' -f3 <<<"$counts")))
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
