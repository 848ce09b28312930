#!/usr/bin/env bash
# Write the performance cases from the model, run them at full size and reduce the logs to figures.
#   dv/tb/run_perf.sh short|full [CASE ...]
# Environment: BUILD_DIR (default build/perf), TB_BUILD (testbench build folder to share, default
# $BUILD_DIR/tb), JOBS, CASE_TIMEOUT (default 600 s for short, 7200 s for full), SEED.
set -u

scale=${1:-}
case "$scale" in
  short) timeout_default=600 ;;
  full) timeout_default=7200 ;;
  *)
    echo "usage: $0 short|full [CASE ...]" >&2
    exit 2
    ;;
esac
shift

root=$(cd "$(dirname "$0")/../.." && pwd)
build_dir=${BUILD_DIR:-$root/build/perf}
mkdir -p "$build_dir"
build_dir=$(cd "$build_dir" && pwd)
tb_build=${TB_BUILD:-$build_dir/tb}
cases_dir=$build_dir/cases_$scale
python=${PYTHON:-python3}

if ! "$python" "$root/dv/model/mkperf.py" --scale "$scale" --out "$cases_dir" "$@"; then
  echo "FAIL perf/generate: the model could not write the cases"
  echo "0 passed, 1 failed"
  exit 1
fi

names=("$@")
if [ ${#names[@]} -eq 0 ]; then
  names=($("$python" -c "import sys; sys.path.insert(0, '$root/dv/model'); import mkperf; print(' '.join(mkperf.BUILDERS))"))
fi

# The case runner's own verdict lines are kept but renamed, because the figures decide the verdict
# Cases with their own plusargs run on their own, after the others
plain=()
special=()
for name in "${names[@]}"; do
  if [ -f "$cases_dir/$name/plusargs.txt" ]; then special+=("$name"); else plain+=("$name"); fi
done

export CASE_TIMEOUT=${CASE_TIMEOUT:-$timeout_default}
if [ ${#plain[@]} -gt 0 ]; then
  BUILD_DIR=$tb_build bash "$root/dv/tb/run_tests.sh" full "${plain[@]/#/$cases_dir/}" | sed -E '/^[0-9]+ passed, [0-9]+ failed$/d; s/^(PASS|FAIL) /run \1 /'
fi
for name in "${special[@]}"; do
  BUILD_DIR=$tb_build PLUSARGS="${PLUSARGS:-} $(cat "$cases_dir/$name/plusargs.txt")" \
    bash "$root/dv/tb/run_tests.sh" full "$cases_dir/$name" | sed -E '/^[0-9]+ passed, [0-9]+ failed$/d; s/^(PASS|FAIL) /run \1 /'
done

"$python" "$root/dv/tb/perf_report.py" --logs "$tb_build/full" "${names[@]/#/$cases_dir/}"
