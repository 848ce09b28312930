#!/usr/bin/env bash
# Coverage builds of the top and unit testbenches, merged into one report against the 90% target.
#   dv/coverage/run_coverage.sh
# Environment: BUILD_DIR (default build/coverage), PYTHON.
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build_dir=${BUILD_DIR:-$root/build/coverage}
build_dir=$(mkdir -p "$build_dir" && cd "$build_dir" && pwd)
python=${PYTHON:-python3}
here=$root/dv/coverage
export COVERAGE=1 PYTHON=$python

# Random-traffic seeds run in the reduced build, with errors, aborts and invalid descriptors
random_seeds=$(grep -v '^#' "$here/random_seeds.txt" | tr '\n' ' ')
full_cases=()
while read -r name; do
  [ -n "$name" ] && full_cases+=("$root/dv/tests/cases/$name")
done < <(grep -v '^#' "$here/full_cases.txt")

rm -rf "$build_dir/top" "$build_dir/unit" "$build_dir/random_cases" "$build_dir/directed_cases"
mkdir -p "$build_dir/logs"
rm -f "$build_dir"/logs/*.log "$build_dir"/logs/*.status "$build_dir/merged.dat" "$build_dir/holes.txt"

# shellcheck disable=SC2086
if ! { "$python" "$root/dv/model/mkrandom.py" --out "$build_dir/random_cases" --size reduced --small $random_seeds &&
  "$python" "$here/mkcover.py" --out "$build_dir/directed_cases"; } >"$build_dir/logs/case_gen.log" 2>&1; then
  tail -n 20 "$build_dir/logs/case_gen.log"
  echo "coverage: case generation failed, see $build_dir/logs/case_gen.log"
  exit 1
fi

# Every run of one group shares a build, and the groups run side by side. The unit testbenches run at
# reduced size only, because at full size they reach no line that the full-size top cases miss.
run_group() {
  local name=$1
  shift
  local start=$SECONDS
  "$@" >"$build_dir/logs/$name.log" 2>&1
  echo "$? $((SECONDS - start))" >"$build_dir/logs/$name.status"
}

top_reduced() {
  SIZE_FILTER=1 BUILD_DIR=$build_dir/top BUILD_JOBS=2 JOBS=2 bash "$root/dv/tb/run_tests.sh" reduced \
    "$root"/dv/tests/cases/*/ "$here"/cases/*/ "$build_dir"/random_cases/random_* "$build_dir"/directed_cases/*/
}

top_full() {
  SIZE_FILTER=1 BUILD_DIR=$build_dir/top BUILD_JOBS=4 JOBS=2 bash "$root/dv/tb/run_tests.sh" full "${full_cases[@]}" \
    "$build_dir"/directed_cases/*/
}

units() {
  local failed=0
  for entry in "dl_chan reduced" "dl_las reduced" "dl_jobq_sched -"; do
    set -- $entry
    echo "== $1 $2"
    SIZE=$2 BUILD_DIR=$build_dir/unit/$1 BUILD_JOBS=2 bash "$root/dv/unit/$1/run.sh" 2>&1 | tail -n 5
    [ "${PIPESTATUS[0]}" -eq 0 ] || { echo "FAIL unit $1 $2"; failed=1; }
  done
  return $failed
}

run_group top_reduced top_reduced &
run_group top_full top_full &
run_group units units &
wait

status=0
for group in top_reduced top_full units; do
  read -r code seconds <"$build_dir/logs/$group.status" 2>/dev/null || code=missing
  result=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build_dir/logs/$group.log" | tail -n 1)
  echo "coverage run $group: exit $code, ${seconds:-?} s ${result:+($result)}"
  if [ "$code" != 0 ]; then
    grep -E '^(FAIL|BUILD FAILED)' "$build_dir/logs/$group.log" | head -n 20 | sed 's/^/    /'
    status=1
  fi
done

mapfile -t data < <(find "$build_dir/top" "$build_dir/unit" -name 'cov*.dat' ! -name '*__verFiles.dat' | sort)
echo "coverage files: ${#data[@]}"
if [ "${#data[@]}" -eq 0 ]; then
  echo "coverage: no coverage data written"
  exit 1
fi
if ! verilator_coverage --write "$build_dir/merged.dat" "${data[@]}" >"$build_dir/logs/merge.log" 2>&1; then
  tail -n 20 "$build_dir/logs/merge.log"
  echo "coverage: merge failed"
  exit 1
fi
rm -rf "$build_dir/annotated"
verilator_coverage --annotate "$build_dir/annotated" --annotate-min 1 "$build_dir/merged.dat" \
  >"$build_dir/logs/annotate.log" 2>&1 || { echo "coverage: annotate failed"; status=1; }

echo
"$python" "$here/report.py" "$build_dir/merged.dat" --holes "$build_dir/holes.txt" || status=1
echo "annotated sources: $build_dir/annotated"
exit $status
