#!/usr/bin/env bash
# Merge the coverage data of the last suite run and report it against the 90% target
#   BUILD=<suite build folder> dv/coverage/run_coverage.sh
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
here=$root/dv/coverage
build=$(cd "${BUILD:-$root/build}" 2>/dev/null && pwd) || {
  echo "coverage: suite build folder ${BUILD:-build} not found, run make test first"
  exit 1
}
python=${PYTHON:-python3}
out=$build/coverage
stamp=$build/logs/coverage_entries.txt

# Only a whole suite run with coverage is merged
if [ ! -f "$stamp" ]; then
  echo "coverage: $stamp not found, the last make test ran without coverage or stopped early"
  exit 1
fi
mapfile -t entries < <(grep -v -E '^(#|[[:space:]]*$)' "$root/dv/suite.txt" | cut -d'|' -f1 | tr -d ' ')
status=0
for entry in "${entries[@]}"; do
  if ! grep -q "^$entry |" "$stamp"; then
    echo "coverage: suite entry $entry did not run with coverage"
    status=1
  fi
done
[ $status -eq 0 ] || exit 1
grep -v '| PASS$' "$stamp" | sed 's/^/coverage: data of a failing entry: /'

rm -rf "$out"
mkdir -p "$out"

# A case that passed in a build with coverage must have written its data
data=()
for entry in "${entries[@]}"; do
  while IFS= read -r file; do data+=("$file"); done < <(find "$build/$entry" -name '*.dat' \( -name 'cov_*' -o -name coverage.dat \) 2>/dev/null | sort)
  while IFS= read -r result; do
    # Entries may run on a build without coverage, and their cases write no data
    grep -q -- --coverage-line "$(dirname "$result")/build.ok" 2>/dev/null || continue
    name=$(basename "$result" .txt)
    name=${name#result_}
    if [ ! -f "$(dirname "$result")/cov_$name.dat" ]; then
      if grep -q '^PASS ' "$result"; then
        echo "coverage: passing case $(sed 's/^PASS //' "$result") wrote no coverage data"
        status=1
      else
        echo "coverage: no data from failing case $(head -n 1 "$result")"
      fi
    fi
  done < <(find "$build/$entry" -name 'result_*.txt' 2>/dev/null)
done
echo "coverage files: ${#data[@]}"
if [ ${#data[@]} -eq 0 ]; then
  echo "coverage: no coverage data under $build"
  exit 1
fi

if ! verilator_coverage --write "$out/merged.dat" "${data[@]}" >"$out/merge.log" 2>&1; then
  tail -n 20 "$out/merge.log"
  echo "coverage: merge failed, see $out/merge.log"
  exit 1
fi
if ! verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" >"$out/annotate.log" 2>&1; then
  tail -n 20 "$out/annotate.log"
  echo "coverage: annotate failed, see $out/annotate.log"
  status=1
fi

echo
"$python" "$here/report.py" "$out/merged.dat" --holes "$out/holes.txt" || status=1
echo "annotated sources: $out/annotated"
exit $status
